# Setup timing of one synthesized unit or of the whole block at the corner whose Liberty
# files are given (run_synth.sh passes the flow's LIB_FILES for CORNER = WC). Ideal clock,
# no wire parasitics: the synthesized netlist is not placed, so only cell delays and pin
# loads count and the figures are optimistic by the wire delay.
# A unit runs in OpenROAD (RI_LEFS and RI_REPAIRED set): after the raw netlist's worst
# slack, the resizer's electrical repair (repair_design: the Liberty's slew, capacitance
# and fanout limits, as the layout flow applies before placement; no timing-driven
# change) sizes the drivers that synthesis could not see loaded (a net into many memory
# macro pins is one output to the technology mapper), the repaired netlist is written to
# RI_REPAIRED and timed. The whole block runs in OpenSTA on the repaired unit netlists.
# Environment: RI_LIBS (Liberty files), RI_NETLIST (one netlist, or for the whole block
# the glue netlist and the unit netlists, linked hierarchically), RI_TOP, RI_SDC;
# RI_LEFS, RI_REPAIRED as above; RI_IOPATHS non-empty also lists the combinational paths
# from an input port to an output port.
# Prints "RI_STA libs_read" and "RI_STA linked" around the netlist reading and linking
# (run_synth.sh fails on a warning between them), then the full worst path, the
# unconstrained-endpoint check and the WNS/TNS reports, then one line
# "RI_STA key=value ..." that run_synth.sh parses; for a hierarchical design one line
# "RI_UNIT_IN <instance> <slack ps> <start> <end>" per unit instance: the worst path
# through the instance's input pins; with RI_IOPATHS, one line
# "RI_IOPATH <input> <output> <worst slack ps>" per pair of port names (bus indices
# dropped) joined by a combinational path, then "RI_IOPATHS count=N".
proc ri_env { name } {
  if { [info exists ::env($name)] } {
    return $::env($name)
  }
  return ""
}
foreach lef [ri_env RI_LEFS] {
  read_lef $lef
}
foreach lib $::env(RI_LIBS) {
  read_liberty $lib
}
puts "RI_STA libs_read"
foreach netlist $::env(RI_NETLIST) {
  read_verilog $netlist
}
link_design $::env(RI_TOP)
puts "RI_STA linked"
read_sdc $::env(RI_SDC)

# The worst of the path ends that find_timing_paths returns, one per path group (clock).
proc ri_worst_end { ends } {
  set worst ""
  foreach e $ends {
    if { $worst == "" || [$e slack] < [$worst slack] } {
      set worst $e
    }
  }
  return $worst
}

set raw_ps none
if { [ri_env RI_REPAIRED] != "" } {
  set raw_end [ri_worst_end [find_timing_paths -path_delay max -group_path_count 1]]
  if { $raw_end == "" } {
    puts "RI_STA error=no_constrained_path"
    exit 1
  }
  set raw_ps [sta::format_time [$raw_end slack] 1]
  puts "RI_STA raw worst path, before the electrical repair"
  report_checks -path_delay max -fields {fanout cap slew} -digits 1
  repair_design
  write_verilog [ri_env RI_REPAIRED]
}

check_setup -verbose -unconstrained_endpoints -no_clock -loops
report_checks -path_delay max -fields {fanout cap slew} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1

set path_end [ri_worst_end [find_timing_paths -path_delay max -group_path_count 1]]
if { $path_end == "" } {
  puts "RI_STA error=no_constrained_path"
  exit 1
}
set path [$path_end path]
set pins [$path pins]

# Logic depth: cell output pins on the path, without the launching register's output.
# Instance pins carry the hierarchy divider; top-level ports do not.
set depth 0
set max_fanout 0
foreach pin $pins {
  set name [get_full_name $pin]
  if { [string first "/" $name] >= 0 && [get_property $pin direction] == "output" } {
    incr depth
    set net [get_nets -of_objects $pin]
    set fanout [llength [get_pins -of_objects $net -filter "direction == input"]]
    if { $fanout > $max_fanout } {
      set max_fanout $fanout
    }
  }
}
# The path's pin list runs from the endpoint back to the clock port for a register start
# (i_clk or i_pclk, then the register's CLK pin); an input-port start ends at that port.
set start_name [get_full_name [lindex $pins end]]
if { $start_name == "i_clk" || $start_name == "i_pclk" } {
  set start_name [get_full_name [lindex $pins end-1]]
}
if { [string first "/" $start_name] >= 0 } {
  incr depth -1
}

set wns_ps [sta::format_time [$path_end slack] 1]
set arrival_ps [sta::format_time [$path_end data_arrival_time] 1]
set end_name [get_full_name [$path_end pin]]
# Register-to-register worst slack, apart from the port budgets of the SDC.
set r2r_end [ri_worst_end [find_timing_paths -path_delay max -group_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]]
if { $r2r_end != "" } {
  set r2r_ps [sta::format_time [$r2r_end slack] 1]
} else {
  set r2r_ps none
}
# Leaf cells of the whole hierarchy (a unit netlist is flat; the whole block has one
# level of unit instances under the glue).
set leaf_cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
set cells [llength $leaf_cells]
set macros [llength [get_cells -quiet -hierarchical -filter "ref_name =~ fake*" *]]

# Clock gates: the integrated clock-gating cells (ri_clk_gate), the worst setup slack at
# their enable pins (the timer's clock-gating check against the rising edge of the
# ungated clock), and the registers left without a clock (a gated clock that does not
# reach its registers would leave them here).
set icgs [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*" *]
set icg_pins {}
foreach icg $icgs {
  lappend icg_pins [get_pins [get_full_name $icg]/ENA]
  lappend icg_pins [get_pins [get_full_name $icg]/SE]
}
set icg_ps none
if { [llength $icg_pins] > 0 } {
  set icg_end [ri_worst_end [find_timing_paths -path_delay max -group_path_count 1 \
    -to $icg_pins]]
  if { $icg_end == "" } {
    puts "RI_STA error=clock_gate_enable_untimed"
    exit 1
  }
  set icg_ps [sta::format_time [$icg_end slack] 1]
}
set clocked 0
foreach clk [all_clocks] {
  incr clocked [llength [all_registers -clock $clk]]
}
set unclocked [expr [llength [all_registers]] - $clocked]

puts "RI_STA cells=$cells macros=$macros slack_ps=$wns_ps r2r_ps=$r2r_ps arrival_ps=$arrival_ps\
 depth=$depth\
max_fanout=$max_fanout icg=[llength $icgs] icg_ps=$icg_ps unclocked=$unclocked raw_ps=$raw_ps\
 start=$start_name end=$end_name"

# Unit boundaries of the whole block: the worst path through each unit's input pins.
foreach inst [get_cells -quiet -filter "is_hierarchical == 1" *] {
  set in_pins [get_pins -quiet -of_objects $inst -filter "direction == input"]
  set u_end ""
  if { [llength $in_pins] > 0 } {
    set u_end [ri_worst_end [find_timing_paths -path_delay max -group_path_count 1 \
      -through $in_pins]]
  }
  if { $u_end == "" } {
    puts "RI_UNIT_IN [get_full_name $inst] untimed - -"
    continue
  }
  set u_pins [[$u_end path] pins]
  set u_start [get_full_name [lindex $u_pins end]]
  if { $u_start == "i_clk" || $u_start == "i_pclk" } {
    set u_start [get_full_name [lindex $u_pins end-1]]
  }
  puts "RI_UNIT_IN [get_full_name $inst] [sta::format_time [$u_end slack] 1] $u_start\
 [get_full_name [$u_end pin]]"
}

# Input-to-output combinational paths: the timing fan-in of every output port bit, traced
# through combinational arcs only (a register's clock-to-output arc ends at the clock
# port, which is left out), reduced to the input ports it reaches.
if { [info exists ::env(RI_IOPATHS)] && $::env(RI_IOPATHS) != "" } {
  set clock_ports {}
  foreach clk [all_clocks] {
    foreach src [get_property $clk sources] {
      lappend clock_ports [get_full_name $src]
    }
  }
  set pair_ins [dict create]
  set pair_outs [dict create]
  foreach out [all_outputs] {
    set out_name [get_full_name $out]
    set out_bus [regsub {\[[0-9]+\]$} $out_name ""]
    foreach pin [get_fanin -to $out -flat -startpoints_only -trace_arcs timing] {
      set name [get_full_name $pin]
      if { [string first "/" $name] >= 0 || [lsearch -exact $clock_ports $name] >= 0 } {
        continue
      }
      set port [get_ports -quiet $name]
      if { $port == "" || [get_property $port direction] != "input" } {
        continue
      }
      set key "[regsub {\[[0-9]+\]$} $name ""] $out_bus"
      dict lappend pair_ins $key $name
      dict lappend pair_outs $key $out_name
    }
  }
  foreach key [lsort [dict keys $pair_ins]] {
    set ins [get_ports [lsort -unique [dict get $pair_ins $key]]]
    set outs [get_ports [lsort -unique [dict get $pair_outs $key]]]
    set io_end [ri_worst_end [find_timing_paths -path_delay max -group_path_count 1 \
      -from $ins -to $outs]]
    if { $io_end != "" } {
      set io_slack [sta::format_time [$io_end slack] 1]
    } else {
      set io_slack untimed
    }
    puts "RI_IOPATH $key $io_slack"
  }
  puts "RI_IOPATHS count=[dict size $pair_ins]"
}
