#!/usr/bin/env bash
# Gate-level checks of the Sensor-hub synthesized netlist of make synth: its whole-block run
# (top:1) leaves in link_sensor/ of the work folder the glue netlist top.v (ri_npu_top,
# units as black boxes) and one netlist per unit (ri_<unit>_top). Both checks run on a
# copy in build/gls.
#   reset: dv/gls/ri_gls_reset_tb.sv in Icarus with the platform's ASAP7 cell models
#          (verilog/stdcell *RVT*.v, empty.v) and the macro models of rtl/common/macros;
#          every register starts unknown and every control output must be known after
#          reset.
#   test:  the top-level tests conv1x1_s and err_rd_bus_s (a read bus error with its
#          completion record) of the dv/**/tests.list files (ri_tb_top with their plusargs,
#          expected values from the reference model) in Verilator, the netlist in place of
#          the RTL through the shell dv/gls/ri_npu_top.sv, built with RI_GLS (the bench's
#          command-processor probes read zero). Both must pass. Cell functions come
#          from the platform's Liberty files (Yosys read_liberty, each unit flattened into
#          one module); the clock-gate cells, which the Liberty files describe by a state
#          table that Yosys does not read, from the platform's Verilog models. Every
#          register and macro word starts random (+verilator+rand+reset+2).
#   shell: the same tests and bench build (RI_GLS, the shell) with the RTL top level
#          (renamed ri_gls_net) in place of the netlist: checks that the shell and the bench
#          fit, without a netlist; not a gate-level result. Not in the default set.
# Usage: bash syn/run_gls.sh [reset] [test] [shell]   (default: reset test)
# Environment: FLOW_HOME, RI_SYN_WORK (make synth work folder, default build/synth),
# RI_GLS_JOBS (compile jobs, default 2).
# Exit status: 0 when every check asked passes, 1 otherwise (a check that cannot run fails).
set -uo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
syn="${RI_SYN_WORK:-${root}/build/synth}"
work="${root}/build/gls"
jobs="${RI_GLS_JOBS:-2}"
test_names=(conv1x1_s err_rd_bus_s)
units=(mac bsch awin wsd cp dma vpp acc spm ras)
# Verilator needs about 35 KB per cell, more than the machine has for the whole netlist
# in one build: the units that the shell does not probe are built one at a time as
# libraries (--lib-create), the probed ones (top_units) with the bench.
lib_units=(mac awin dma cp acc wsd vpp)
top_units=(ri_ras ri_spm ri_bsch)
seq=asap7sc7p5t_SEQ_RVT_TT_220101.v
checks=("$@")
[[ ${#checks[@]} -gt 0 ]] || checks=(reset test)
export TMPDIR=/tmp
cd "${root}" || exit 1
# No ulimit -v memory cap: Verilator 5.052 is killed under a 16 GB address-space limit
# (elaboration of the bench, signal 9); the run takes the machine's synthesis slot instead
# (the largest step, the post-processor library, uses about 6.5 GB).

declare -A verdict=()
fail() {
  echo "run_gls: $1" >&2
  return 1
}

# The netlist: every file of a finished whole-block run, each newer than the start of its
# synthesis (its stamp) and none of its sources changed since then (as syn/run_synth.sh
# checks before linking).
copy_netlist() {
  local u net stamp src newer
  [[ -n "${FLOW_HOME:-}" && -d "${FLOW_HOME}/platforms/asap7" ]] ||
    fail "FLOW_HOME does not point to the OpenROAD flow" || return 1
  [[ -s "${syn}/top_sensor.sum" ]] || fail "no finished top:1 run in ${syn}" || return 1
  rm -rf "${work}/net"
  mkdir -p "${work}/net"
  for u in top "${units[@]}"; do
    net="${syn}/link_sensor/${u}.v"
    stamp="${syn}/${u}_sensor.stamp"
    [[ -s "${net}" && -f "${stamp}" && "${net}" -nt "${stamp}" ]] ||
      fail "${net} missing or older than its synthesis (${stamp})" || return 1
    src="rtl/${u} syn/wrap/ri_syn_${u}.sv"
    [[ "${u}" == top ]] && src=rtl/top
    # shellcheck disable=SC2086
    newer="$(find ${src} rtl/pkg rtl/common syn/config.mk -newer "${stamp}" -type f -print -quit)"
    [[ -z "${newer}" ]] || fail "${newer} changed after ${u} was synthesized" || return 1
    cp "${net}" "${work}/net/${u}.v" || return 1
  done
}

cells="${FLOW_HOME:-}/platforms/asap7/verilog/stdcell"
nets=()
for u in top "${units[@]}"; do nets+=("${work}/net/${u}.v"); done

# Last RESULT line of a log is PASS.
passed() {
  [[ "$(grep '^RESULT:' "$1" | tail -n 1)" == "RESULT: PASS" ]]
}

check_reset() {
  local log="${work}/reset_build.log" sc rc=0
  nice -n 10 iverilog -g2012 -gsupported-assertions -s ri_gls_reset_tb -o "${work}/reset.vvp" \
    dv/gls/ri_gls_reset_tb.sv "${nets[@]}" rtl/common/macros/*.sv "${cells}"/*RVT*.v \
    "${cells}/empty.v" > "${log}" 2>&1 || fail "reset: compile failed, see ${log}" || return 1
  # A port width mismatch or any other warning means the bench does not fit the netlist.
  ! grep -i 'warning' "${log}" || fail "reset: compile warnings, see ${log}" || return 1
  # Both reset scenarios of the bench; each must pass.
  for sc in together staggered; do
    nice -n 10 vvp -n "${work}/reset.vvp" "+SCENARIO=${sc}" > "${work}/reset_${sc}.log" 2>&1 || true
    tail -n 3 "${work}/reset_${sc}.log"
    if passed "${work}/reset_${sc}.log"; then
      echo "run_gls: reset: ${sc}: PASS"
    else
      echo "run_gls: reset: ${sc}: FAIL, see ${work}/reset_${sc}.log"
      rc=1
    fi
  done
  return ${rc}
}

check_test() {
  local line top flist cfg args seed libs=() lib=() sel g f u t rc=0 vl="${work}/vl"
  local -A targs=()
  # the flags of dv/bin/runtests.py; modules without a timescale get the bench's 1 ps
  local vflags=(-Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -O2
    --assert --timescale 1ps/1ps -j "${jobs}")
  for t in "${test_names[@]}"; do
    line="$(find dv -name tests.list -exec awk -v n="${t}" '$1 == n' {} +)"
    read -r _ top flist cfg args <<< "${line}"
    [[ "${top}" == ri_tb_top && "${cfg}" == sensor ]] ||
      fail "test: ${t} is not a Sensor-hub ri_tb_top test in a dv/**/tests.list" || return 1
    targs[${t}]="${args}"
  done
  for g in AO INVBUF OA SEQ SIMPLE; do
    f=("${FLOW_HOME}/platforms/asap7/lib/NLDM/asap7sc7p5t_${g}_RVT_TT_nldm_"*.lib*)
    [[ ${#f[@]} -eq 1 && -f "${f[0]}" ]] || fail "test: no single ${g} RVT TT Liberty file" ||
      return 1
    libs+=("read_liberty -ignore_miss_func ${f[0]};")
  done
  rm -rf "${vl}"
  mkdir -p "${vl}"
  # One Yosys run per library unit, then one for the glue with the probed units: each
  # unit flattened into one module (less memory than one run on the whole netlist).
  for u in "${lib_units[@]}" bench; do
    echo "run_gls: test: flatten ${u} ($(date -u +%H:%M))"
    if [[ "${u}" == bench ]]; then
      f="${work}/net/top.v"
      for g in "${top_units[@]}"; do f+=" ${work}/net/${g#ri_}.v"; done
      g="hierarchy -top ri_npu_top; setattr -mod -set keep_hierarchy 1 ${top_units[*]/%/_top}"
      sel="rename ri_npu_top ri_gls_net; select ri_gls_net ${top_units[*]/%/_top}"
    else
      f="${work}/net/${u}.v"
      g="hierarchy -top ri_${u}_top"
      sel="select ri_${u}_top"
    fi
    nice -n 10 yosys -q -l "${vl}/${u}_yosys.log" -p "${libs[*]} read_verilog ${f}; ${g};
      flatten; ${sel}; write_verilog -noattr -selected ${vl}/${u}.v" > /dev/null 2>&1 ||
      fail "test: yosys failed, see ${vl}/${u}_yosys.log" || return 1
  done
  for u in "${lib_units[@]}"; do
    echo "run_gls: test: verilator library ri_${u}_top ($(date -u +%H:%M))"
    nice -n 10 verilator --cc --build "${vflags[@]}" --lib-create "ri_${u}_top" \
      --top-module "ri_${u}_top" -Mdir "${vl}/${u}" "${vl}/${u}.v" "${cells}/${seq}" \
      rtl/common/macros/*.sv > "${vl}/${u}.log" 2>&1 ||
      fail "test: verilator build of ri_${u}_top failed, see ${vl}/${u}.log" || return 1
    lib+=("${vl}/${u}/ri_${u}_top.sv" "${vl}/${u}/libri_${u}_top.a")
  done
  echo "run_gls: test: verilator bench ($(date -u +%H:%M))"
  nice -n 10 verilator --binary --timing "${vflags[@]}" -f dv/gls/gls_tb.f "${vl}/bench.v" \
    "${cells}/${seq}" "${lib[@]}" --top-module ri_tb_top +define+RI_CONFIG_SENSOR +define+RI_GLS \
    -Mdir "${vl}/tb" -o sim > "${vl}/tb.log" 2>&1 ||
    fail "test: verilator build failed, see ${vl}/tb.log" || return 1
  for t in "${test_names[@]}"; do
    args="${targs[${t}]}"
    seed="$(sed -n 's/.*+SEED=\([0-9]*\).*/\1/p' <<< "${args}")"
    seed="${seed:-1}"
    echo "run_gls: test: ${t} ($(date -u +%H:%M))"
    # shellcheck disable=SC2086
    nice -n 10 "${vl}/tb/sim" ${args} +verilator+rand+reset+2 "+verilator+seed+${seed}" \
      > "${work}/test_${t}.log" 2>&1 || true
    tail -n 6 "${work}/test_${t}.log"
    if passed "${work}/test_${t}.log"; then
      echo "run_gls: test: ${t}: PASS"
    else
      echo "run_gls: test: ${t}: FAIL, see ${work}/test_${t}.log"
      rc=1
    fi
  done
  return ${rc}
}

# The tests of check_test on the RTL through the shell (RI_GLS bench).
check_shell() {
  local t line args seed rc=0 d="${work}/shell"
  rm -rf "${d}"
  mkdir -p "${d}"
  # the netlist is Sensor-hub and has no parameter: so is the stand-in's default
  sed -e 's/^module ri_npu_top\b/module ri_gls_net/' \
    -e 's/\(parameter *int unsigned CONFIG *= *\)CONFIG_VISION/\1CONFIG_SENSOR/' \
    rtl/top/ri_npu_top.sv > "${d}/ri_gls_net.sv"
  grep -q 'CONFIG = CONFIG_SENSOR' "${d}/ri_gls_net.sv" ||
    fail "shell: the RTL top's CONFIG default was not set to Sensor-hub" || return 1
  { grep -v '^-f rtl/top/top.f' rtl/ri_npu.f
    echo "${d}/ri_gls_net.sv"
    sed -n '/^dv\/gls\/ri_npu_top.sv/,$p' dv/gls/gls_tb.f; } > "${d}/tb.f"
  echo "run_gls: shell: verilator bench ($(date -u +%H:%M))"
  nice -n 10 verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
    --x-initial unique -O2 --assert -j "${jobs}" -f "${d}/tb.f" --top-module ri_tb_top \
    +define+RI_CONFIG_SENSOR +define+RI_GLS -Mdir "${d}/obj" -o sim > "${d}/build.log" 2>&1 ||
    fail "shell: verilator build failed, see ${d}/build.log" || return 1
  for t in "${test_names[@]}"; do
    line="$(find dv -name tests.list -exec awk -v n="${t}" '$1 == n' {} +)"
    read -r _ _ _ _ args <<< "${line}"
    [[ -n "${args}" ]] || fail "shell: no test ${t}" || return 1
    seed="$(sed -n 's/.*+SEED=\([0-9]*\).*/\1/p' <<< "${args}")"
    # shellcheck disable=SC2086
    nice -n 10 "${d}/obj/sim" ${args} +verilator+rand+reset+2 "+verilator+seed+${seed:-1}" \
      > "${d}/test_${t}.log" 2>&1 || true
    if passed "${d}/test_${t}.log"; then
      echo "run_gls: shell: ${t}: PASS"
    else
      echo "run_gls: shell: ${t}: FAIL, see ${d}/test_${t}.log"
      rc=1
    fi
  done
  return ${rc}
}

mkdir -p "${work}"
status=0
ok=1
if [[ " ${checks[*]} " == *" reset "* || " ${checks[*]} " == *" test "* ]]; then
  if copy_netlist; then ok=1; else ok=0; fi
fi
for c in "${checks[@]}"; do
  t0=${SECONDS}
  case "${c}" in
    reset) [[ ${ok} -eq 1 ]] && check_reset ;;
    test) [[ ${ok} -eq 1 ]] && check_test ;;
    shell) check_shell ;;
    *) fail "unknown check '${c}'" ;;
  esac
  if [[ $? -eq 0 && ${ok} -eq 1 ]]; then verdict[${c}]=PASS; else verdict[${c}]=FAIL; status=1; fi
  echo "run_gls: ${c}: ${verdict[${c}]} ($((SECONDS - t0)) s)"
done
for c in "${checks[@]}"; do
  echo "gls ${c}: ${verdict[${c}]}"
done
exit ${status}
