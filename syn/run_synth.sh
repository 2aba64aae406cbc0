#!/usr/bin/env bash
# ASAP7 synthesis and setup timing of Rialto-NPU: every unit on its own and the whole block.
# A unit (wrapper syn/wrap/ri_syn_<unit>.sv, constraints syn/ri_unit.sdc, or syn/ri_npu.sdc
# for ras, which has the APB clock too) goes through the stock OpenROAD flow's synthesis
# step on asap7 with the settings of syn/config.mk (memory macros included), then OpenROAD
# times its netlist at the WC corner before and after the resizer's electrical repair
# (syn/ri_unit_sta.tcl; the repaired netlist is kept beside the synthesized one). The
# whole block (unit name top) is hierarchical: the flow synthesizes ri_npu_top with every
# unit a black box (the glue logic and reset synchronizers), and OpenSTA links that
# netlist with the repaired unit netlists of the same configuration from this work folder
# (each module renamed from ri_syn_<unit> to the unit's ri_<unit>_top) and times the
# whole block with syn/ri_npu.sdc, every path between units through the units' own gates.
# Usage: bash syn/run_synth.sh [--timing-only] [--jobs N] [unit:config ...]
#   config 0 Vision-inference, 1 Sensor-hub; default: every unit at config 1, the
#   Sensor-hub block, every unit at config 0, the Vision-inference block. top:c needs the
#   unit netlists of config c in the work folder, none of the unit's sources (its folder,
#   rtl/pkg, rtl/common, its wrapper, syn/config.mk) changed since its synthesis started;
#   a missing or older one fails the run. --timing-only times the netlists already in the
#   work folder again (the same age check applies to every run) instead of synthesizing.
#   --jobs N runs up to N unit runs at once (default RI_SYN_JOBS, else 1); the whole-block
#   runs start after every unit run of the call has finished.
# Environment: FLOW_HOME (OpenROAD-flow-scripts flow folder), RI_SYN_WORK (work folder,
# default build/synth), NUM_CORES (default 2).
# Output, in the work folder: per-run logs; summary.txt, one line per run of this call:
# cells of the timed netlist (memory macros counted as one cell each), macros, area (um2,
# macros included, of the synthesized netlist), worst setup slack (ps) of a unit's
# synthesized netlist before the electrical repair (raw), then of the timed netlist over
# all paths and over register-to-register paths only, the worst path's logic depth,
# largest fanout, start and end point, the number of clock-gate cells and the worst slack
# at their enable pins, and the number of input-to-output combinational port pairs of a
# unit; iopaths.txt, those pairs, each checked against syn/io_paths_allowed.txt;
# <unit>_<tag>.sum and .io, the same lines of one run.
# Exit status: 1 when a step fails, a report line cannot be parsed, a register has no
# clock or a netlist does not link cleanly; 2 when every step ran and a timed netlist has
# negative setup slack or a unit has a combinational input-to-output path that
# syn/io_paths_allowed.txt does not list; 0 otherwise.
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
timing_only=0
jobs="${RI_SYN_JOBS:-1}"
while [[ $# -gt 0 ]]; do
  case "$1" in
    --timing-only) timing_only=1; shift ;;
    --jobs) jobs="${2:-}"; shift 2 ;;
    *) break ;;
  esac
done
if [[ ! "${jobs}" =~ ^[1-9][0-9]*$ ]]; then
  echo "run_synth: --jobs needs a positive count" >&2
  exit 1
fi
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

# Flow variable of one run (make -s print-VAR), empty when not found.
flow_var() {
  local unit="$1" config="$2" var="$3"
  make -f "${FLOW_HOME}/Makefile" DESIGN_CONFIG="${root}/syn/config.mk" RI_UNIT="${unit}" \
    RI_CONFIG="${config}" WORK_HOME="${work}" -s "print-${var}" |
    sed -n "s/^${var}: *//p"
}

# Sources a unit netlist depends on: its folder, the packages, the common cells and macro
# models, its wrapper and the flow settings (the flow's technology mapping takes its clock
# period from syn/config.mk, not from an SDC file).
unit_sources() {
  local u="$1"
  echo "${root}/rtl/${u}" "${root}/rtl/pkg" "${root}/rtl/common" \
    "${root}/syn/wrap/ri_syn_${u}.sv" "${root}/syn/config.mk"
}

# Fails when a netlist is missing, or a source of the unit (top: the glue) changed after
# its synthesis started (the stamp file the run touched before starting the flow).
check_fresh() {
  local u="$1" net="$2" stamp="$3" newer src
  if [[ ! -s "${net}" || ! -f "${stamp}" || ! "${net}" -nt "${stamp}" ]]; then
    echo "run_synth: no netlist ${net} of a finished synthesis (stamp ${stamp})" >&2
    exit 1
  fi
  if [[ "${u}" == top ]]; then
    src="${root}/rtl/top ${root}/rtl/pkg ${root}/rtl/common ${root}/syn/config.mk"
  else
    src="$(unit_sources "${u}")"
  fi
  # shellcheck disable=SC2086
  newer="$(find ${src} -newer "${stamp}" -print -quit)"
  if [[ -n "${newer}" ]]; then
    echo "run_synth: ${newer} changed after ${net} was synthesized; synthesize it again" >&2
    exit 1
  fi
}

mkdir -p "${work}"
summary="${work}/summary.txt"
iopaths="${work}/iopaths.txt"
sum_fmt='%-5s %-6s %8s %6s %11s %9s %9s %9s %5s %6s %4s %8s %7s  %s\n'
# shellcheck disable=SC2059
sum_head="$(printf "${sum_fmt}" unit config cells macros area_um2 raw_ps slack_ps r2r_ps \
  depth fanout icg icg_ps iopaths "worst path (start -> end)")"
io_head="$(printf '%-5s %-6s %-24s %-24s %9s  %s' unit config input output slack_ps verdict)"

# One run (unit:config): synthesis unless --timing-only, timing, then its own summary line
# (<unit>_<tag>.sum) and input-to-output pairs (<unit>_<tag>.io). Exits 1 on a failure.
run_one() {
  local run="$1" unit config tag design sdc flow log results reports libs lefs d
  local netlists unit_area link_dir u u_res u_net u_stat u_area netlist stamp stat area
  local sta_log io repaired timer link_warn line cells macros slack r2r depth fanout
  local start end icg icg_ps unclocked raw v npairs pin pout pslack verdict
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
  rm -f "${work}/${unit}_${tag}.sum" "${work}/${unit}_${tag}.io"

  results="$(flow_var "${unit}" "${config}" RESULTS_DIR)"
  reports="$(flow_var "${unit}" "${config}" REPORTS_DIR)"
  libs="$(flow_var "${unit}" "${config}" LIB_FILES)"
  lefs="$(flow_var "${unit}" "${config}" TECH_LEF) $(flow_var "${unit}" "${config}" SC_LEF)"
  lefs="${lefs} $(flow_var "${unit}" "${config}" ADDITIONAL_LEFS)"
  if [[ -z "${results}" || -z "${reports}" || -z "${libs}" || -z "${lefs// /}" ]]; then
    echo "run_synth: ${unit} ${tag}: flow variables not found" >&2
    exit 1
  fi
  if [[ ${timing_only} -eq 0 ]]; then
    # Start from nothing: the flow's own dependencies do not cover syn/config.mk.
    for d in results logs reports objects; do
      rm -rf "${work}/${d}/asap7/${unit}_${tag}"
    done
  fi

  # The whole block links the repaired unit netlists of this configuration: each must
  # exist, come from a finished run and be newer than the unit's sources.
  netlists=()
  unit_area=0
  if [[ "${unit}" == top ]]; then
    link_dir="${work}/link_${tag}"
    rm -rf "${link_dir}"
    mkdir -p "${link_dir}"
    for u in "${units[@]}"; do
      u_res="$(flow_var "${u}" "${config}" RESULTS_DIR)"
      u_net="${u_res}/1_2_repaired.v"
      u_stat="$(flow_var "${u}" "${config}" REPORTS_DIR)/synth_stat.txt"
      if [[ ! -s "${u_stat}" || ! -s "${work}/${u}_${tag}.sum" ]]; then
        echo "run_synth: top ${tag}: no finished run of ${u}:${config} in ${work}" >&2
        exit 1
      fi
      check_fresh "${u}" "${u_res}/1_2_yosys.v" "${work}/${u}_${tag}.stamp"
      if [[ ! "${u_net}" -nt "${u_res}/1_2_yosys.v" ]]; then
        echo "run_synth: top ${tag}: ${u_net} missing or older than its netlist" >&2
        exit 1
      fi
      u_area="$(sed -n "s/^ *Chip area for module '\\\\ri_syn_${u}': *\([0-9.]*\)$/\1/p" \
        "${u_stat}")"
      if [[ -z "${u_area}" ]]; then
        echo "run_synth: top ${tag}: no area in ${u_stat}" >&2
        exit 1
      fi
      unit_area="$(awk -v a="${unit_area}" -v b="${u_area}" 'BEGIN { printf "%.2f", a + b }')"
      if [[ "$(grep -c "^module ri_syn_${u}[ (]" "${u_net}")" -ne 1 ]]; then
        echo "run_synth: top ${tag}: ${u_net} does not hold module ri_syn_${u}" >&2
        exit 1
      fi
      sed "s/^module ri_syn_${u}\([ (]\)/module ri_${u}_top\1/" "${u_net}" > "${link_dir}/${u}.v"
      netlists+=("${link_dir}/${u}.v")
    done
  fi

  # The Yosys netlist is the last file of the flow's synthesis step that timing needs; the
  # flow's synth target goes on to load it into an OpenROAD database for the layout steps.
  netlist="${results}/1_2_yosys.v"
  stamp="${work}/${unit}_${tag}.stamp"
  if [[ ${timing_only} -eq 0 ]]; then
    touch "${stamp}"
    echo "run_synth: ${unit} ${tag}: synthesis ($(date -u +%H:%M))"
    if ! "${flow[@]}" "${netlist}" > "${log}" 2>&1; then
      echo "run_synth: ${unit} ${tag}: synthesis failed, see ${log}" >&2
      exit 1
    fi
  fi
  check_fresh "${unit}" "${netlist}" "${stamp}"
  stat="${reports}/synth_stat.txt"
  area="$(sed -n "s/^ *Chip area for module '\\\\${design}': *\([0-9.]*\)$/\1/p" "${stat}")"
  if [[ -z "${area}" ]]; then
    echo "run_synth: ${unit} ${tag}: no area in ${stat}" >&2
    exit 1
  fi
  if [[ "${unit}" == top ]]; then
    # The glue netlist's units are black-box instances with parameter values; OpenSTA
    # links them by name, so the values are dropped from the copy it reads.
    python3 - "${netlist}" "${link_dir}/top.v" "${units[@]}" <<'EOF'
import re
import sys
src, dst, units = sys.argv[1], sys.argv[2], sys.argv[3:]
text = open(src).read()
count = 0
for u in units:
    pat = re.compile(r"^(\s*)ri_%s_top\s*#\(.*?\)\s*(u_%s\s*\()" % (u, u), re.M | re.S)
    text, n = pat.subn(r"\1ri_%s_top \2" % u, text)
    if n != 1:
        sys.exit("run_synth: glue netlist has %d instances of ri_%s_top" % (n, u))
    count += n
open(dst, "w").write(text)
EOF
    netlists=("${link_dir}/top.v" "${netlists[@]}")
    area="$(awk -v a="${area}" -v b="${unit_area}" 'BEGIN { printf "%.2f", a + b }')"
  else
    netlists=("${netlist}")
  fi

  echo "run_synth: ${unit} ${tag}: timing ($(date -u +%H:%M))"
  sta_log="${work}/${unit}_${tag}_sta.log"
  # A unit in OpenROAD (electrical repair, repaired netlist written), the whole block in
  # OpenSTA (the hierarchy of repaired unit netlists as it is).
  if [[ "${unit}" != top ]]; then
    io=1
    repaired="${results}/1_2_repaired.v"
    rm -f "${repaired}"
    timer=(openroad -no_init -exit)
  else
    io=""
    repaired=""
    lefs=""
    timer=(sta -no_init -exit)
  fi
  if ! RI_LIBS="${libs}" RI_LEFS="${lefs}" RI_NETLIST="${netlists[*]}" RI_TOP="${design}" \
    RI_SDC="${sdc}" RI_IOPATHS="${io}" RI_REPAIRED="${repaired}" \
    "${timer[@]}" "${root}/syn/ri_unit_sta.tcl" > "${sta_log}" 2>&1
  then
    echo "run_synth: ${unit} ${tag}: timing failed, see ${sta_log}" >&2
    exit 1
  fi
  # Reading and linking the netlists must be clean: a warning there (an unknown port, a
  # width mismatch, a missing cell) means the timed design is not the synthesized one.
  link_warn="$(sed -n '/^RI_STA libs_read$/,/^RI_STA linked$/p' "${sta_log}" |
    grep -i -E 'warning|error' || true)"
  if ! grep -q '^RI_STA linked$' "${sta_log}" || [[ -n "${link_warn}" ]]; then
    echo "run_synth: ${unit} ${tag}: netlist did not link cleanly, see ${sta_log}" >&2
    exit 1
  fi
  line="$(grep '^RI_STA cells=' "${sta_log}" || true)"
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
  icg="$(field icg)"
  icg_ps="$(field icg_ps)"
  unclocked="$(field unclocked)"
  raw="$(field raw_ps)"
  for v in cells macros slack r2r depth fanout start end icg icg_ps unclocked raw; do
    if [[ -z "${!v}" ]]; then
      echo "run_synth: ${unit} ${tag}: '${v}' missing from ${sta_log}" >&2
      exit 1
    fi
  done
  if [[ -n "${repaired}" && ! -s "${repaired}" ]]; then
    echo "run_synth: ${unit} ${tag}: no repaired netlist, see ${sta_log}" >&2
    exit 1
  fi
  if [[ "${unclocked}" != 0 ]]; then
    echo "run_synth: ${unit} ${tag}: ${unclocked} registers without a clock, see ${sta_log}" >&2
    exit 1
  fi
  for v in slack r2r icg_ps; do
    if [[ "${!v}" != none ]] && awk -v s="${!v}" 'BEGIN { exit !(s < 0) }'; then
      :
    fi
  done

  npairs=-
  : > "${work}/${unit}_${tag}.io"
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
      fi
      printf '%-5s %-6s %-24s %-24s %9s  %s\n' "${unit}" "${tag}" "${pin}" "${pout}" \
        "${pslack}" "${verdict}" >> "${work}/${unit}_${tag}.io"
    done < <(grep '^RI_IOPATH ' "${sta_log}")
  fi
  # shellcheck disable=SC2059
  printf "${sum_fmt}" "${unit}" "${tag}" "${cells}" "${macros}" "${area}" "${raw}" \
    "${slack}" "${r2r}" "${depth}" "${fanout}" "${icg}" "${icg_ps}" "${npairs}" \
    "${start} -> ${end}" > "${work}/${unit}_${tag}.sum"
}

# Unit runs, up to $jobs at once, then the whole-block runs in order.
failed=0
declare -A pid_of=()
for run in "${runs[@]}"; do
  [[ "${run%%:*}" == top ]] && continue
  while [[ "$(jobs -rp | wc -l)" -ge "${jobs}" ]]; do
    wait -n || true
  done
  run_one "${run}" &
  pid_of["${run}"]=$!
done
for run in "${!pid_of[@]}"; do
  if ! wait "${pid_of[${run}]}"; then
    echo "run_synth: ${run} failed" >&2
    failed=1
  fi
done
if [[ ${failed} -ne 0 ]]; then
  exit 1
fi
for run in "${runs[@]}"; do
  [[ "${run%%:*}" == top ]] || continue
  (run_one "${run}") || exit 1
done

# The summary of this call, in the order of its runs, from the runs' own files.
echo "${sum_head}" > "${summary}"
echo "${io_head}" > "${iopaths}"
late=0
bad_io=0
for run in "${runs[@]}"; do
  unit="${run%%:*}"
  tag="$([[ "${run##*:}" == 0 ]] && echo vision || echo sensor)"
  if [[ ! -s "${work}/${unit}_${tag}.sum" || ! -f "${work}/${unit}_${tag}.io" ]]; then
    echo "run_synth: ${run}: no summary line" >&2
    exit 1
  fi
  cat "${work}/${unit}_${tag}.sum" >> "${summary}"
  cat "${work}/${unit}_${tag}.io" >> "${iopaths}"
  # columns 7, 8 and 12: slack, register to register, clock-gate enables
  if awk '{ for (i = 7; i <= 12; i += (i == 8 ? 4 : 1))
            if ($i != "none" && $i + 0 < 0) bad = 1 } END { exit !bad }' \
    "${work}/${unit}_${tag}.sum"; then
    late=1
  fi
  if grep -q 'NOT ALLOWED' "${work}/${unit}_${tag}.io"; then
    bad_io=1
  fi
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
