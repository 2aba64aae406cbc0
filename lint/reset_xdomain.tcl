# Reset crossings of ri_ras_top for one configuration (environment CONFIG): fails when the
# assertion of one domain's reset reaches a register of the other clock combinationally.
# Rule (requirements, coding standard; integration chapter, Reset): either reset may be
# asserted alone and asynchronously, so i_presetn may enter the i_clk domain, and i_rst_n
# the i_pclk domain, only through a register of that domain. The design is elaborated,
# flattened and mapped to single-bit gates and flops (one net per bit); for each flop of
# one clock the check follows the other reset's fan-out through combinational gates only
# and fails if it reaches the flop's D (data, enable, synchronous reset) or clock pin, or
# any asynchronous pin. Allowed: the asynchronous load pins of the capture flops of
# ri_reset_sync (asynchronous assertion is what that cell is for; its output is taken
# from its last flop). i_test_en is tied low: it is static and low in functional
# operation (integration chapter, Scan test enable). A path through a register of the
# other clock is a data crossing, not judged here. The check fails, rather than passes,
# when it finds no flop of either clock, a flop on neither clock, a cell type it does
# not handle, or a reset whose own domain it does not reach.
set cfg $::env(CONFIG)
if {$cfg eq "0"} {
  set cfg_name CFG_VISION
} elseif {$cfg eq "1"} {
  set cfg_name CFG_SENSOR
} else {
  error "reset_xdomain: CONFIG must be 0 or 1, not '$cfg'"
}
yosys read_slang -f rtl/ri_npu.f --top ri_ras_top -G CFG=ri_cfg_pkg::$cfg_name
yosys hierarchy -check -top ri_ras_top
yosys proc
yosys connect -set i_test_en 1'b0
yosys opt_expr
yosys opt_clean
yosys techmap
yosys opt_expr
yosys opt_clean
yosys splitnets -ports

# Only single-bit gates and the two flop types of a synchronous and an asynchronous-load
# flop may remain (no memory, latch, black box or other storage the check would miss).
set comb "t:\$_AND_ t:\$_OR_ t:\$_XOR_ t:\$_XNOR_ t:\$_NOT_ t:\$_MUX_ t:\$_BUF_ %u %u %u %u %u %u"
yosys select -set ff t:\$_DFF_P_ t:\$_ALDFF_PN_ t:\$_ALDFF_PP_ %u %u
yosys select -assert-none t:* {*}$comb %d @ff %d
yosys select -set clk_ff w:i_clk %coe* %co1:+\[C\] @ff %i
yosys select -set pclk_ff w:i_pclk %coe* %co1:+\[C\] @ff %i
yosys select -assert-any @clk_ff
yosys select -assert-any @pclk_ff
yosys select -assert-none @ff @clk_ff %d @pclk_ff %d
yosys select -assert-none @clk_ff @pclk_ff %i
# the capture flops of the reset synchronizers: u_cdc_rst_c (i_clk), u_core_rst_p (i_pclk)
yosys select -set rsync a:src=*ri_reset_sync.sv* @ff %i
yosys select -assert-any @rsync @clk_ff %i
yosys select -assert-any @rsync @pclk_ff %i

file mkdir build/lint
set fails {}
foreach {rst own other clk} {i_presetn pclk_ff clk_ff i_clk i_rst_n clk_ff pclk_ff i_pclk} {
  yosys select -set cone w:$rst %coe*
  # the reset reaches its own domain's flops (the cone is followed at all)
  yosys select -assert-any @cone %co1 @$own %i
  yosys select -set bad @cone %co1 @$other %i @rsync %d @cone %co1:+\[D,C\] @$other %i %u
  set f build/lint/reset_xdomain_$cfg.txt
  yosys tee -q -o $f select -list @bad %co1:+\[Q\] w:* %i
  set regs {}
  set fh [open $f]
  foreach line [split [read $fh] "\n"] {
    if {[regexp {^ri_ras_top/(.*?)(\[[0-9]+\])?$} [string trim $line] -> name]} {
      lappend regs $name
    }
  }
  close $fh
  set regs [lsort -unique $regs]
  if {[llength $regs] > 0} {
    lappend fails "$rst reaches [llength $regs] $clk registers combinationally:"
    foreach r $regs {
      lappend fails "  $r"
    }
  }
}
if {[llength $fails] > 0} {
  puts "reset_xdomain CONFIG=$cfg: FAIL"
  foreach l $fails {
    puts $l
  }
  error "reset_xdomain CONFIG=$cfg: reset crossings not through a register of the domain"
}
puts "reset_xdomain CONFIG=$cfg: no reset reaches the other clock's registers combinationally"
