# Layout timing constraints of one unit of Rialto-NPU (syn/wrap/ri_syn_*.sv), every unit
# the same file, for make pnr (syn/run_pnr.sh, through syn/pnr.mk). ASAP7 units:
# picoseconds. The clock and port budget of syn/ri_unit.sdc and syn/ri_npu.sdc: core clock
# 400 MHz; a unit with an APB port (i_pclk, the register unit ras) also has the 100 MHz
# APB clock; 30% of the period outside the unit on every input and every output port as
# the maximum delay, and 0 as the minimum: an input may change at the clock edge at the
# port and an output must hold past it, so every port path is hold-checked and the layout's
# hold repair buffers it where the unit's clock tree delays its registers.
# Unlike syn/ri_unit.sdc, the resets are timed: after placement the flow has built their
# buffer trees, so every reset input keeps its input delay and has no exception.
set core_period 2500
set apb_period  10000

create_clock -name core_clk -period $core_period [get_ports i_clk]

# Ports whose name matches none of the patterns (OpenSTA has no remove_from_collection).
proc ri_ports_except {ports patterns} {
  set kept {}
  foreach port $ports {
    set name [get_full_name $port]
    set hit 0
    foreach pat $patterns {
      if {[string match $pat $name]} {
        set hit 1
      }
    }
    if {!$hit} {
      lappend kept $port
    }
  }
  return $kept
}

set apb_in_pat  {i_presetn i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}
set apb_out_pat {o_prdata* o_pready o_pslverr}
if {[llength [get_ports -quiet i_pclk]] > 0} {
  create_clock -name apb_clk -period $apb_period [get_ports i_pclk]
  # Every path between the two clocks goes through the common cells' synchronizers and
  # handshake CDC (ri_sync, ri_reset_sync, the APB request/response handshake), which
  # are built to take an asynchronous input; the clocks are asynchronous to each other.
  set_clock_groups -asynchronous -group {core_clk} -group {apb_clk}
  set_input_delay  -max [expr 0.3 * $apb_period] -clock apb_clk [get_ports $apb_in_pat]
  set_input_delay  -min 0 -clock apb_clk [get_ports $apb_in_pat]
  set_output_delay -max [expr 0.3 * $apb_period] -clock apb_clk [get_ports $apb_out_pat]
  set_output_delay -min 0 -clock apb_clk [get_ports $apb_out_pat]
  set core_in  [ri_ports_except [all_inputs -no_clocks] $apb_in_pat]
  set core_out [ri_ports_except [all_outputs] $apb_out_pat]
} else {
  set core_in  [all_inputs -no_clocks]
  set core_out [all_outputs]
}
set_input_delay  -max [expr 0.3 * $core_period] -clock core_clk $core_in
set_input_delay  -min 0 -clock core_clk $core_in
set_output_delay -max [expr 0.3 * $core_period] -clock core_clk $core_out
set_output_delay -min 0 -clock core_clk $core_out
