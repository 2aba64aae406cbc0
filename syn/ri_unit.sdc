# Timing constraints of one compute unit synthesized on its own (syn/wrap/ri_syn_*.sv),
# ASAP7 units: picoseconds. The same core clock and port budget as ri_npu.sdc: 400 MHz,
# 30% of the period outside the unit on every input and every output as the maximum delay
# (a path from a port to a register, or a register to a port, has 70% of the period inside
# the unit) and 0 as the minimum (an input may change at the clock edge at the port).
set core_period 2500

create_clock -name core_clk -period $core_period [get_ports i_clk]

set_input_delay  -max [expr 0.3 * $core_period] -clock core_clk [all_inputs -no_clocks]
set_input_delay  -min 0 -clock core_clk [all_inputs -no_clocks]
set_output_delay -max [expr 0.3 * $core_period] -clock core_clk [all_outputs]
set_output_delay -min 0 -clock core_clk [all_outputs]

# i_rst_n comes from the reset synchronizer in ri_npu_top (a register on core_clk). In a
# synthesized netlist it is one unbuffered net to every controlled register, so its delay
# says nothing until the layout flow has built its buffer tree; it is timed after placement.
set_false_path -from [get_ports {i_rst_n}]
