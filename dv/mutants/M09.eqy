# Equivalence attempt for mutant M09 (dv/mutants/mutants.txt: the reset and flush value of
# su_oy_r in the pooling reader, '0 -> '1), Sensor-hub. It runs in a copy of the repository
# where rtl/ holds the mutant and gold_rtl/ the unmutated RTL, with build/gold.f listing
# gold_rtl/ as rtl/ri_npu.f lists rtl/ (dv/bin/mutants.py writes both for an equivalent
# row). Every name is matched, su_oy_r included; each partition between matched nets is
# compared by sby (k-induction). Result on this tree: stopped at a 20-minute limit while
# eqy was still partitioning (8,116 partitions); the partition of su_oy_r compares its
# next-state logic from any state, where the two reset values differ, so it cannot pass.
# The row stays waived (reason in the table).
[gold]
read_slang -f build/gold.f --top ri_npu_top -G CONFIG=1 --keep-hierarchy
hierarchy -top ri_vpp_pool$ri_npu_top.u_vpp.u_pool
proc
rename ri_vpp_pool$ri_npu_top.u_vpp.u_pool ri_vpp_pool_s
memory -nomap

[gate]
read_slang -f rtl/ri_npu.f --top ri_npu_top -G CONFIG=1 --keep-hierarchy
hierarchy -top ri_vpp_pool$ri_npu_top.u_vpp.u_pool
proc
rename ri_vpp_pool$ri_npu_top.u_vpp.u_pool ri_vpp_pool_s
memory -nomap

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla
timeout 900
