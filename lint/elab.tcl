# Elaborates the whole design for one configuration (environment CONFIG) and fails on an
# unintended latch, a combinational loop, or an undriven or multiply driven net.
# read_slang elaborates a flattened netlist; the only intended latch is the one inside the
# clock-gate wrapper, identified by its source file.
set cfg $::env(CONFIG)
yosys read_slang -f rtl/ri_npu.f --top ri_npu_top -G CONFIG=$cfg
yosys hierarchy -check -top ri_npu_top
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr %u %u %u \
  a:src=*ri_clk_gate.sv* %d
yosys opt_clean
yosys check -assert
