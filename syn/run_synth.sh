#!/usr/bin/env bash
# ASAP7 synthesis and setup timing of Rialto-NPU: every unit on its own and the whole block.
# A unit (wrapper syn/wrap/ri_syn_<unit>.sv, constraints syn/ri_unit.sdc, or syn/ri_npu.sdc
# for ras, which has the APB clock too) or the whole block (unit name top: ri_npu_top,
# syn/ri_npu.sdc) goes through the stock OpenROAD flow's synthesis step on asap7 with the
# settings of syn/config.mk (memory macros included), then OpenSTA times the netlist at the
# WC corner (syn/ri_unit_sta.tcl).
# Usage: bash syn/run_synth.sh [unit:config ...]   config 0 Vision-inference, 1 Sensor-hub
#   default: every unit at config 1, the Sensor-hub block, every unit at config 0, the
#   Vision-inference block.
# Environment: FLOW_HOME (OpenROAD-flow-scripts flow folder), RI_SYN_WORK (work folder,
# default build/synth), NUM_CORES (default 2).
# Output, in the work folder: per-run logs; summary.txt, one line per run: cells (memory
# macros counted as one cell each), macros, area (um2, macros included), worst setup slack
# (ps) over all paths and over register-to-register paths only, the worst path's logic
# depth, largest fanout, start and end point, and the number of input-to-output
# combinational port pairs of a unit; iopaths.txt, those pairs, each checked against
# syn/io_paths_allowed.txt.
# Exit status: 1 when a step fails or a report line cannot be parsed; 2 when every step ran
# and a run has negative setup slack or a unit has a combinational input-to-output path
# that syn/io_paths_allowed.txt does not list; 0 otherwise.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
work="${RI_SYN_WORK:-$root/build/synth}"
cores="${NUM_CORES:-2}"
allowed="${root}/syn/io_paths_allowed.txt"
export TMPDIR=/tmp

if [[ -z "${FLOW_HOME:-}" || ! -f "${FLOW_HOME}/Makefile" ]]; then
  echo "run_synth: FLOW_HOME does not point to the OpenROAD flow" >&2
  exit 1
fi
if [[ ! -f "${allowed}" ]]; then
  echo "run_synth: ${allowed} missing" >&2
  exit 1
fi

units=(mac bsch awin wsd cp dma vpp acc spm ras)
if [[ $# -gt 0 ]]; then
  runs=("$@")
else
  runs=("${units[@]/%/:1}" top:1 "${units[@]/%/:0}" top:0)
fi

# Allowed input-to-output paths: "unit input output reason...", input and output are port
# names without bus index, shell patterns allowed; '#' starts a comment.
io_allowed() {
  local u="$1" i="$2" o="$3" au ai ao rest
  while read -r au ai ao rest; do
    [[ -z "${au}" || "${au}" == \#* ]] && continue
    if [[ -z "${rest}" ]]; then
      echo "run_synth: ${allowed}: line without a reason: ${au} ${ai} ${ao}" >&2
      exit 1
    fi
    # shellcheck disable=SC2053
    if [[ "${u}" == "${au}" && "${i}" == ${ai} && "${o}" == ${ao} ]]; then
      return 0
    fi
  done < "${allowed}"
  return 1
}

mkdir -p "${work}"
summary="${work}/summary.txt"
iopaths="${work}/iopaths.txt"
printf '%-5s %-6s %8s %6s %11s %9s %9s %5s %6s %7s  %s\n' unit config cells macros area_um2 \
  slack_ps r2r_ps depth fanout iopaths "worst path (start -> end)" > "${summary}"
printf '%-5s %-6s %-24s %-24s %9s  %s\n' unit config input output slack_ps verdict \
  > "${iopaths}"
late=0
bad_io=0

for run in "${runs[@]}"; do
  unit="${run%%:*}"
  config="${run##*:}"
  case "${config}" in
    0) tag=vision ;;
    1) tag=sensor ;;
    *) echo "run_synth: bad config in '${run}'" >&2; exit 1 ;;
  esac
  case "${unit}" in
    top) design=ri_npu_top; sdc="${root}/syn/ri_npu.sdc" ;;
    ras) design=ri_syn_ras; sdc="${root}/syn/ri_npu.sdc" ;;
    *)   design="ri_syn_${unit}"; sdc="${root}/syn/ri_unit.sdc" ;;
  esac
  if [[ "${unit}" != top && ! -f "${root}/syn/wrap/${design}.sv" ]]; then
    echo "run_synth: no wrapper for unit '${unit}'" >&2
    exit 1
  fi
  flow=(make -f "${FLOW_HOME}/Makefile" DESIGN_CONFIG="${root}/syn/config.mk"
    RI_UNIT="${unit}" RI_CONFIG="${config}" WORK_HOME="${work}" NUM_CORES="${cores}")
  log="${work}/${unit}_${tag}.log"

  # Start from nothing: the flow's own dependencies do not cover syn/config.mk.
  for d in results logs reports objects; do
    rm -rf "${work}/${d}/asap7/${unit}_${tag}"
  done
  results="$("${flow[@]}" -s print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: *//p')"
  reports="$("${flow[@]}" -s print-REPORTS_DIR | sed -n 's/^REPORTS_DIR: *//p')"
  libs="$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: *//p')"
  if [[ -z "${results}" || -z "${reports}" || -z "${libs}" ]]; then
    echo "run_synth: ${unit} ${tag}: flow variables not found" >&2
    exit 1
  fi

  # The Yosys netlist is the last file of the flow's synthesis step that timing needs; the
  # flow's synth target goes on to load it into an OpenROAD database for the layout steps.
  netlist="${results}/1_2_yosys.v"
  echo "run_synth: ${unit} ${tag}: synthesis ($(date -u +%H:%M))"
  if ! "${flow[@]}" "${netlist}" > "${log}" 2>&1; then
    echo "run_synth: ${unit} ${tag}: synthesis failed, see ${log}" >&2
    exit 1
  fi
  stat="${reports}/synth_stat.txt"
  area="$(sed -n "s/^ *Chip area for module '\\\\${design}': *\([0-9.]*\)$/\1/p" "${stat}")"
  if [[ -z "${area}" ]]; then
    echo "run_synth: ${unit} ${tag}: no area in ${stat}" >&2
    exit 1
  fi

  echo "run_synth: ${unit} ${tag}: timing ($(date -u +%H:%M))"
  sta_log="${work}/${unit}_${tag}_sta.log"
  io=""
  if [[ "${unit}" != top ]]; then
    io=1
  fi
  if ! RI_LIBS="${libs}" RI_NETLIST="${netlist}" RI_TOP="${design}" RI_SDC="${sdc}" \
    RI_IOPATHS="${io}" sta -no_init -exit "${root}/syn/ri_unit_sta.tcl" > "${sta_log}" 2>&1
  then
    echo "run_synth: ${unit} ${tag}: timing failed, see ${sta_log}" >&2
    exit 1
  fi
  line="$(grep '^RI_STA ' "${sta_log}" || true)"
  field() {
    sed -n "s/.* $1=\([^ ]*\).*/\1/p" <<< " ${line}"
  }
  cells="$(field cells)"
  macros="$(field macros)"
  slack="$(field slack_ps)"
  r2r="$(field r2r_ps)"
  depth="$(field depth)"
  fanout="$(field max_fanout)"
  start="$(field start)"
  end="$(field end)"
  for v in cells macros slack r2r depth fanout start end; do
    if [[ -z "${!v}" ]]; then
      echo "run_synth: ${unit} ${tag}: '${v}' missing from ${sta_log}" >&2
      exit 1
    fi
  done
  if awk -v s="${slack}" 'BEGIN { exit !(s < 0) }'; then
    late=1
  fi

  npairs=-
  if [[ -n "${io}" ]]; then
    npairs="$(sed -n 's/^RI_IOPATHS count=\([0-9]*\)$/\1/p' "${sta_log}")"
    if [[ -z "${npairs}" ]]; then
      echo "run_synth: ${unit} ${tag}: no input-to-output path count in ${sta_log}" >&2
      exit 1
    fi
    if [[ "$(grep -c '^RI_IOPATH ' "${sta_log}" || true)" -ne "${npairs}" ]]; then
      echo "run_synth: ${unit} ${tag}: input-to-output path list incomplete" >&2
      exit 1
    fi
    while read -r _ pin pout pslack; do
      if io_allowed "${unit}" "${pin}" "${pout}"; then
        verdict=allowed
      else
        verdict="NOT ALLOWED"
        bad_io=1
      fi
      printf '%-5s %-6s %-24s %-24s %9s  %s\n' "${unit}" "${tag}" "${pin}" "${pout}" \
        "${pslack}" "${verdict}" >> "${iopaths}"
    done < <(grep '^RI_IOPATH ' "${sta_log}")
  fi
  printf '%-5s %-6s %8s %6s %11s %9s %9s %5s %6s %7s  %s -> %s\n' "${unit}" "${tag}" \
    "${cells}" "${macros}" "${area}" "${slack}" "${r2r}" "${depth}" "${fanout}" "${npairs}" \
    "${start}" "${end}" >> "${summary}"
done

cat "${summary}"
echo
cat "${iopaths}"
status=0
if [[ ${late} -ne 0 ]]; then
  echo "run_synth: negative setup slack at the WC corner"
  status=2
fi
if [[ ${bad_io} -ne 0 ]]; then
  echo "run_synth: combinational input-to-output paths not in syn/io_paths_allowed.txt"
  status=2
fi
if [[ ${status} -eq 0 ]]; then
  echo "run_synth: every run meets its clocks; every input-to-output path is allowed"
fi
exit ${status}
