#!/usr/bin/env bash
# Unit-by-unit ASAP7 synthesis and setup timing of Rialto-NPU's compute units.
# Each unit (wrapper syn/wrap/ri_syn_<unit>.sv, settings syn/config.mk, constraints
# syn/ri_unit.sdc) goes through the stock OpenROAD flow's synthesis step on asap7, then
# OpenSTA times the netlist at the WC corner (syn/ri_unit_sta.tcl).
# Usage: bash syn/run_synth.sh [unit:config ...]   config 0 Vision-inference, 1 Sensor-hub
#   default: every unit at config 1, then mac and bsch at config 0.
# Environment: FLOW_HOME (OpenROAD-flow-scripts flow folder), RI_SYN_WORK (work folder,
# default build/synth), NUM_CORES (default 2).
# Output: per-unit logs under the work folder and the table in $RI_SYN_WORK/summary.txt:
#   cells and area (um2) of the netlist, black-box instances, worst setup slack (ps) over
#   all paths and over register-to-register paths only, and the worst path's logic depth,
#   largest fanout, start and end point.
# Exit status: 1 when a step fails or a report line cannot be parsed, 2 when every step
# ran and a unit has negative setup slack, 0 when every unit meets the clock.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
work="${RI_SYN_WORK:-$root/build/synth}"
cores="${NUM_CORES:-2}"
export TMPDIR=/tmp

if [[ -z "${FLOW_HOME:-}" || ! -f "${FLOW_HOME}/Makefile" ]]; then
  echo "run_synth: FLOW_HOME does not point to the OpenROAD flow" >&2
  exit 1
fi

if [[ $# -gt 0 ]]; then
  runs=("$@")
else
  runs=(mac:1 bsch:1 awin:1 wsd:1 cp:1 dma:1 vpp:1 acc:1 mac:0 bsch:0)
fi

mkdir -p "${work}"
summary="${work}/summary.txt"
printf '%-5s %-6s %7s %10s %5s %9s %9s %5s %6s  %s\n' unit config cells area_um2 bbox slack_ps \
  r2r_ps depth fanout "worst path (start -> end)" > "${summary}"
late=0

for run in "${runs[@]}"; do
  unit="${run%%:*}"
  config="${run##*:}"
  case "${config}" in
    0) tag=vision ;;
    1) tag=sensor ;;
    *) echo "run_synth: bad config in '${run}'" >&2; exit 1 ;;
  esac
  if [[ ! -f "${root}/syn/wrap/ri_syn_${unit}.sv" ]]; then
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
  bbox="$("${flow[@]}" -s print-SYNTH_BLACKBOXES | sed -n 's/^SYNTH_BLACKBOXES: *//p')"
  bbox="$(echo ${bbox})"
  if [[ -z "${results}" || -z "${reports}" || -z "${libs}" ]]; then
    echo "run_synth: ${unit} ${tag}: flow variables not found" >&2
    exit 1
  fi

  # The flow's synth target ends by loading the netlist into OpenROAD (1_synth.odb), which
  # needs a LEF view of every cell; a black box has none, so a unit with black boxes stops
  # at the Yosys netlist, the last file of the same synthesis step.
  target=synth
  if [[ -n "${bbox}" ]]; then
    target="${results}/1_2_yosys.v"
  fi
  echo "run_synth: ${unit} ${tag}: synthesis (${target##*/})"
  if ! "${flow[@]}" "${target}" > "${log}" 2>&1; then
    echo "run_synth: ${unit} ${tag}: synthesis failed, see ${log}" >&2
    exit 1
  fi

  # OpenSTA's Verilog reader takes no parameter list on an instance: drop the parameters
  # of black-box instances (Yosys keeps them) in a copy; STA links them as black boxes.
  netlist="${results}/1_2_yosys.v"
  boxes=0
  if [[ -n "${bbox}" ]]; then
    netlist="${work}/${unit}_${tag}_sta.v"
    awk -v boxes="${bbox}" '
      BEGIN { n = split(boxes, b, " "); for (i = 1; i <= n; i++) box[b[i]] = 1 }
      skip && /^ *\) / { sub(/^ *\) /, "  "); print; skip = 0; next }
      skip { next }
      $2 == "#(" && ($1 in box) { print "  " $1; skip = 1; next }
      { print }
    ' "${results}/1_2_yosys.v" > "${netlist}"
    for m in ${bbox}; do
      boxes=$((boxes + $(grep -c "^  ${m}\$" "${netlist}" || true)))
    done
    if [[ ${boxes} -eq 0 ]]; then
      echo "run_synth: ${unit} ${tag}: black boxes ${bbox} not found in the netlist" >&2
      exit 1
    fi
  fi
  stat="${reports}/synth_stat.txt"
  area="$(sed -n "s/^ *Chip area for module '\\\\ri_syn_${unit}': *\([0-9.]*\)$/\1/p" "${stat}")"
  if [[ -z "${area}" ]]; then
    echo "run_synth: ${unit} ${tag}: no area in ${stat}" >&2
    exit 1
  fi

  echo "run_synth: ${unit} ${tag}: timing"
  sta_log="${work}/${unit}_${tag}_sta.log"
  if ! RI_LIBS="${libs}" RI_NETLIST="${netlist}" RI_TOP="ri_syn_${unit}" \
    RI_SDC="${root}/syn/ri_unit.sdc" \
    sta -no_init -exit "${root}/syn/ri_unit_sta.tcl" > "${sta_log}" 2>&1; then
    echo "run_synth: ${unit} ${tag}: timing failed, see ${sta_log}" >&2
    exit 1
  fi
  line="$(grep '^RI_STA ' "${sta_log}" || true)"
  field() {
    sed -n "s/.* $1=\([^ ]*\).*/\1/p" <<< "${line}"
  }
  cells="$(field cells)"
  slack="$(field slack_ps)"
  r2r="$(field r2r_ps)"
  depth="$(field depth)"
  fanout="$(field max_fanout)"
  start="$(field start)"
  end="$(field end)"
  for v in cells slack r2r depth fanout start end; do
    if [[ -z "${!v}" ]]; then
      echo "run_synth: ${unit} ${tag}: '${v}' missing from ${sta_log}" >&2
      exit 1
    fi
  done
  if awk -v s="${slack}" 'BEGIN { exit !(s < 0) }'; then
    late=1
  fi
  printf '%-5s %-6s %7s %10s %5s %9s %9s %5s %6s  %s -> %s\n' "${unit}" "${tag}" "${cells}" \
    "${area}" "${boxes}" "${slack}" "${r2r}" "${depth}" "${fanout}" "${start}" "${end}" \
    >> "${summary}"
done

cat "${summary}"
if [[ ${late} -ne 0 ]]; then
  echo "run_synth: negative setup slack at 2500 ps (WC corner)"
  exit 2
fi
echo "run_synth: every unit meets 2500 ps at the WC corner"
