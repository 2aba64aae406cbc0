# Timing constraints of ri_npu_top (ASAP7 units: picoseconds).
# Core clock 400 MHz, APB clock 100 MHz, asynchronous to each other: every crossing is
# inside the common cells (synchronizers, handshake CDC), so the clock groups are exclusive.
set core_period 2500
set apb_period  10000

create_clock -name core_clk -period $core_period [get_ports i_clk]
create_clock -name apb_clk  -period $apb_period  [get_ports i_pclk]
set_clock_groups -asynchronous -group {core_clk} -group {apb_clk}

# Port delays: 30% of the period on both sides of the boundary as the maximum, 0 as the
# minimum (an input may change at the clock edge at the port, an output must hold past it).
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
set apb_in_pat  {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}
set apb_out_pat {o_prdata* o_pready o_pslverr}
set core_in  [ri_ports_except [all_inputs] \
  [concat {i_clk i_pclk i_rst_n i_presetn i_test_en} $apb_in_pat]]
set apb_in   [get_ports $apb_in_pat]
set apb_out  [get_ports $apb_out_pat]
set core_out [ri_ports_except [all_outputs] $apb_out_pat]

foreach {ports clk period} [list $core_in core_clk $core_period $apb_in apb_clk $apb_period] {
  set_input_delay -max [expr 0.3 * $period] -clock $clk $ports
  set_input_delay -min 0 -clock $clk $ports
}
foreach {ports clk period} [list $core_out core_clk $core_period $apb_out apb_clk $apb_period] {
  set_output_delay -max [expr 0.3 * $period] -clock $clk $ports
  set_output_delay -min 0 -clock $clk $ports
}

# Resets are synchronized inside the block (ri_reset_sync); the test enable is static.
set_input_delay -max [expr 0.3 * $core_period] -clock core_clk [get_ports {i_rst_n i_test_en}]
set_input_delay -min 0 -clock core_clk [get_ports {i_rst_n i_test_en}]
set_input_delay -max [expr 0.3 * $apb_period]  -clock apb_clk  [get_ports {i_presetn}]
set_input_delay -min 0 -clock apb_clk  [get_ports {i_presetn}]
set_false_path -from [get_ports {i_rst_n i_presetn i_test_en}]
