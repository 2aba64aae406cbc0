#!/usr/bin/env bash
# ASAP7 placement and routing of Rialto-NPU's Sensor-hub configuration, unit by unit (make
# pnr). Each unit (wrapper syn/wrap/ri_syn_<unit>.sv) goes through the stock OpenROAD flow
# with the settings of syn/pnr.mk (syn/config.mk and the layout settings) and the
# constraints of syn/ri_unit_pnr.sdc: synthesis, floorplan, placement, clock tree, global
# and detailed route, then the finish step's report (extraction of the routed wires and
# timing at the WC and BC corners; the GDS merge is not run). Checks, read from the flow's
# own files:
#   constraints: the flow's check_setup (floorplan log) warns of nothing, so every input
#     and output port has a delay, every register a clock and every endpoint a constraint;
#   every net routed: the route step's design_is_routed check (the step fails with
#     "Design has unrouted nets" otherwise);
#   0 detailed-route DRC violations: the route metrics' count and the router's final
#     violation report (5_route_drc.rpt) both 0;
#   setup and hold: the worst path of the finish report's report_checks -path_delay max
#     and min (over both corners, each path naming its corner; equal to the finish
#     metrics' worst slacks) has slack >= 0: setup met at WC and BC, hold at BC and WC.
# Usage: bash syn/run_pnr.sh [--check-only] [unit ...]
#   default: every Sensor-hub unit, fewest cells first; --check-only checks the runs
#   already in the work folder again instead of running the flow.
# Environment: FLOW_HOME (OpenROAD-flow-scripts flow folder), RI_PNR_WORK (work folder,
# default build/pnr), NUM_CORES (default 3).
# Output: <unit>_sensor.log (the flow's output) and summary.txt in the work folder: one
# line per unit of this call as it finishes (standard cells + macros, cell area um2,
# utilization, worst setup and hold slack in ps with their corner, DRC count, unrouted
# nets, run time in s as the sum of the step logs' elapsed times, verdict), then a status
# line; a unit without a line was not run. Exit status: 1 when a flow step fails or a
# report cannot be parsed, 2 when a check fails, 0 only when every check passed for every
# unit asked.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
work="${RI_PNR_WORK:-$root/build/pnr}"
cores="${NUM_CORES:-3}"
# Yosys's abc can hang where TMPDIR is long (as in syn/run_synth.sh and the Makefile).
export TMPDIR=/tmp
# Sensor-hub units, fewest cells first (make synth).
all_units=(ras mac awin spm bsch cp dma acc wsd vpp)

if [[ -z "${FLOW_HOME:-}" || ! -f "${FLOW_HOME}/Makefile" ]]; then
  echo "run_pnr: FLOW_HOME does not point to the OpenROAD flow" >&2
  exit 1
fi
check_only=0
if [[ "${1:-}" == --check-only ]]; then
  check_only=1
  shift
fi
units=("$@")
[[ ${#units[@]} -gt 0 ]] || units=("${all_units[@]}")
mkdir -p "${work}"
summary="${work}/summary.txt"
fmt='%-5s %9s %9s %6s %12s %12s %5s %8s %7s  %s\n'
# shellcheck disable=SC2059
printf "${fmt}" unit cells area_um2 util setup_ws_ps hold_ws_ps drc unrouted time_s verdict \
  > "${summary}"

# One summary line of the current unit.
line() {
  # shellcheck disable=SC2059
  printf "${fmt}" "${unit}" "$@" >> "${summary}"
}

# Value of a key in a flow metrics file (JSON), empty when absent.
metric() {
  jq -r --arg k "$2" '.[$k] // empty' "$1" 2>/dev/null || true
}

# Worst slack of a report_checks section of the finish report (one path per clock group,
# each headed by its corner) as "<slack>@<corner>", empty when the section has no path.
worst_path() {
  awk -v sec="finish report_checks -path_delay $2" '
    $0 == sec { on = 1; next }
    on && /^finish report_/ { exit }
    on && /^Corner: / { corner = $2 }
    on && /slack \((MET|VIOLATED)\)/ && (best == "" || $1 + 0 < best + 0) {
      best = $1; at = corner }
    END { if (best != "") print best "@" at }' "$1"
}

# Run time of the flow (s): the sum of the "Elapsed time" lines of its step logs.
flow_secs() {
  awk '/^Elapsed time: / { sub(/\[.*/, "", $3); n = split($3, t, ":"); s = t[n] + 60 * t[n - 1];
      if (n == 3) s += 3600 * t[1]; sum += s; found = 1 }
    END { if (found) printf "%d\n", sum }' "$1"/*.log
}

# Warnings of the flow's check_setup (floorplan log): ports without a delay, registers
# without a clock, unconstrained endpoints. "none" when the section is there and empty.
setup_warnings() {
  awk '/^Floorplan check_setup$/ { on = 1; next }
    on && /^number instances in verilog/ { done = 1; exit }
    on && /Warning/ { n++ }
    END { if (done) print (n ? n : "none") }' "$1"
}

for unit in "${units[@]}"; do
  if [[ ! " ${all_units[*]} " == *" ${unit} "* ]]; then
    echo "run_pnr: unknown unit '${unit}'" >&2
    exit 1
  fi
done

status=0
for unit in "${units[@]}"; do
  flow=(make -f "${FLOW_HOME}/Makefile" DESIGN_CONFIG="${root}/syn/pnr.mk" RI_UNIT="${unit}"
    RI_CONFIG=1 WORK_HOME="${work}" NUM_CORES="${cores}")
  nick="${unit}_sensor"
  logs="${work}/logs/asap7/${nick}/base"
  reports="${work}/reports/asap7/${nick}/base"
  log="${work}/${nick}.log"
  if [[ ${check_only} -eq 0 ]]; then
    # Start from nothing: the flow's own dependencies do not cover syn/pnr.mk.
    for d in results logs reports objects; do
      rm -rf "${work:?}/${d}/asap7/${nick}"
    done
    echo "run_pnr: ${unit}: flow to the finish report ($(date -u +%H:%M))"
    flow_ok=1
    "${flow[@]}" "${logs}/6_report.log" > "${log}" 2>&1 || flow_ok=0
  else
    flow_ok=1
    [[ -s "${logs}/6_report.log" ]] || flow_ok=0
  fi
  secs="$(flow_secs "${logs}" 2>/dev/null || true)"
  if [[ ${flow_ok} -eq 0 ]]; then
    # The route step itself fails when a net is left unrouted (design_is_routed).
    if grep -q 'Design has unrouted nets' "${logs}/5_2_route.log" 2>/dev/null; then
      echo "run_pnr: ${unit}: nets left unrouted, see ${logs}/5_2_route.log" >&2
      line - - - - - - ">0" "${secs}" "FAIL (unrouted)"
      [[ ${status} -eq 1 ]] || status=2
    elif [[ ! -d "${logs}" ]]; then
      echo "run_pnr: ${unit}: no run in ${work}" >&2
      line - - - - - - - - "FAIL (not run)"
      status=1
    else
      echo "run_pnr: ${unit}: a flow step failed, see ${log}" >&2
      line - - - - - - - "${secs:--}" "FAIL (flow step)"
      status=1
    fi
    continue
  fi

  fin="${logs}/6_report.json"
  rpt="${reports}/6_finish.rpt"
  drc_rpt="${reports}/5_route_drc.rpt"
  cells="$(metric "${fin}" finish__design__instance__count__stdcell)"
  macros="$(metric "${fin}" finish__design__instance__count__macros)"
  area="$(metric "${fin}" finish__design__instance__area)"
  util="$(metric "${fin}" finish__design__instance__utilization)"
  [[ -z "${util}" ]] || util="$(awk -v u="${util}" 'BEGIN { printf "%.1f%%", 100 * u }')"
  setup_m="$(metric "${fin}" finish__timing__setup__ws)"
  hold_m="$(metric "${fin}" finish__timing__hold__ws)"
  drc="$(metric "${logs}/5_2_route.json" detailedroute__route__drc_errors)"
  setup="$(worst_path "${rpt}" max 2>/dev/null || true)"
  hold="$(worst_path "${rpt}" min 2>/dev/null || true)"
  cons="$(setup_warnings "${logs}/2_1_floorplan.log" 2>/dev/null || true)"
  # The route step ran design_is_routed and went on, so no net is left unrouted.
  unrouted=""
  if [[ -s "${logs}/5_2_route.log" ]] && ! grep -q 'unrouted nets' "${logs}/5_2_route.log"; then
    unrouted=0
  fi
  missing=""
  for v in cells macros area util setup_m hold_m drc setup hold cons unrouted secs; do
    [[ -n "${!v}" ]] || missing="${missing} ${v}"
  done
  [[ -f "${drc_rpt}" ]] || missing="${missing} drc_report"
  # The figures of the report's paths and of the flow's metrics must agree.
  if [[ -z "${missing}" ]] && ! awk -v a="${setup%@*}" -v b="${setup_m}" -v c="${hold%@*}" \
    -v d="${hold_m}" 'BEGIN { exit !((a - b) ^ 2 < 0.0001 && (c - d) ^ 2 < 0.0001) }'; then
    missing=" slack(report ${setup} ${hold}, metrics ${setup_m} ${hold_m})"
  fi
  if [[ -n "${missing}" ]]; then
    echo "run_pnr: ${unit}: not found in the flow's reports:${missing}" >&2
    line - - - - - - - "${secs}" "FAIL (unparsed:${missing})"
    status=1
    continue
  fi
  # The router's final report lists one "violation type:" entry per violation left.
  drc_listed="$(grep -c 'violation type:' "${drc_rpt}" || true)"
  fails=""
  [[ "${cons}" == none ]] || fails="${fails} constraints(${cons} check_setup warnings)"
  [[ "${drc}" == 0 && "${drc_listed}" == 0 ]] || fails="${fails} drc"
  awk -v s="${setup%@*}" 'BEGIN { exit !(s + 0 >= 0) }' || fails="${fails} setup"
  awk -v s="${hold%@*}" 'BEGIN { exit !(s + 0 >= 0) }' || fails="${fails} hold"
  if [[ -n "${fails}" ]]; then
    verdict="FAIL (${fails# })"
    [[ ${status} -eq 1 ]] || status=2
  else
    verdict=pass
  fi
  line "${cells}+${macros}m" "${area}" "${util}" "${setup}" "${hold}" "${drc}" "${unrouted}" \
    "${secs}" "${verdict}"
done

case ${status} in
  0) echo "status: every unit asked (${units[*]}) passed every check" >> "${summary}" ;;
  1) echo "status: a flow step failed or a report was not parsed" >> "${summary}" ;;
  *) echo "status: a check failed" >> "${summary}" ;;
esac
cat "${summary}"
exit ${status}
