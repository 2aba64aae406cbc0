# Reset crossings of ri_ras_top for one configuration (environment CONFIG), run by make
# elab. Rule (requirements, coding standard; integration chapter, Reset): either reset may
# be asserted alone and asynchronously, so i_presetn may enter the i_clk domain, and
# i_rst_n the i_pclk domain, only through a flop of that domain built to sample an
# asynchronous level: the data input of a ri_sync synchronizer.
# The design is elaborated with ri_sync as a black box (the technology wrapper of a
# synchronizer cell; its output is a register of its clock), flattened and mapped to
# single-bit gates and flops. From each reset the check follows the assertion through
# combinational gates and through the asynchronous pins of flops (an asynchronously reset
# flop passes the assertion on at once) and fails if it reaches, in the other clock's
# domain, a flop's D (data, enable, synchronous reset) or clock pin, the reset or clock
# input of a synchronizer, or an asynchronous pin of a flop. Allowed: the data input of a
# synchronizer, and the capture flops of ri_reset_sync (catching an asynchronous request
# is what that cell is for; all its stages are reset by the request at once, so their D
# pins do not matter while it is low). i_test_en is tied low: it is static and low in
# functional operation (integration chapter, Scan test enable). A path through a register
# of the other clock is a data crossing, not judged here. The check fails, rather than
# passes, when it finds no flop of either clock, a storage element on neither clock, a
# cell type it does not handle, or a reset that does not reach its own domain.
set cfg $::env(CONFIG)
if {$cfg eq "0"} {
  set cfg_name CFG_VISION
} elseif {$cfg eq "1"} {
  set cfg_name CFG_SENSOR
} else {
  error "reset_xdomain: CONFIG must be 0 or 1, not '$cfg'"
}
yosys read_slang -f rtl/ri_npu.f --top ri_ras_top -G CFG=ri_cfg_pkg::$cfg_name \
  --blackboxed-module ri_sync
yosys hierarchy -check -top ri_ras_top
yosys proc
yosys connect -set i_test_en 1'b0
yosys opt_expr
yosys opt_clean
yosys techmap
yosys opt_expr
yosys opt_clean
yosys splitnets -ports

# Only single-bit gates, a synchronous and an asynchronous-load flop type and the
# synchronizer black box may remain (no memory, latch or other storage the check misses).
set comb "t:\$_AND_ t:\$_OR_ t:\$_XOR_ t:\$_XNOR_ t:\$_NOT_ t:\$_MUX_ t:\$_BUF_ %u %u %u %u %u %u"
yosys select -set ff t:\$_DFF_P_ t:\$_ALDFF_PN_ t:\$_ALDFF_PP_ %u %u
yosys select -set sync t:ri_sync
yosys select -assert-none t:* {*}$comb %d @ff %d @sync %d
foreach {clk dom} {i_clk clk i_pclk pclk} {
  yosys select -set ${dom}_ff w:$clk %coe* %co1:+\[C\] @ff %i
  yosys select -set ${dom}_sync w:$clk %coe* %co1:+\[i_clk\] @sync %i
  yosys select -set ${dom}_all @${dom}_ff @${dom}_sync %u
  yosys select -assert-any @${dom}_ff
}
yosys select -assert-none @ff @sync %u @clk_all %d @pclk_all %d
yosys select -assert-none @clk_all @pclk_all %i
# the capture flops of the reset synchronizers
yosys select -set rsync a:src=*ri_reset_sync.sv* @ff %i

file mkdir build/lint
set f build/lint/reset_xdomain_$cfg.txt
set fails {}
foreach {rst own other clk} {i_presetn pclk clk i_clk i_rst_n clk pclk i_pclk} {
  # everything the assertion reaches at once: gates, and the outputs of flops whose
  # asynchronous pins it reaches
  yosys select -set cone w:$rst %coe*
  for {set i 0} {$i < 8} {incr i} {
    yosys select -set cone @cone @cone %co1:+\[L,AD\] @ff %i %co1:+\[Q\] %coe* %u
  }
  yosys select -assert-none @cone %co1:+\[L,AD\] @ff %i %co1:+\[Q\] %coe* @cone %d
  # the nets it reaches, and the pins of flops and synchronizers on them
  yosys select -set net @cone w:* %i
  yosys select -assert-any @net %co1 @${own}_all %i
  yosys select -set bad_ff @net %co1:+\[D,L,AD\] @${other}_ff %i @rsync %d \
    @net %co1:+\[C\] @${other}_ff %i %u
  yosys select -set bad_sync @net %co1:+\[i_rst_n,i_clk\] @${other}_sync %i
  yosys tee -q -o $f select -list @bad_ff %co1:+\[Q\] w:* %i @bad_sync %u
  # every line of the list names a register or synchronizer net; a line that does not is
  # an error, so a listing this script cannot read never passes
  set regs {}
  set fh [open $f]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {![regexp {^ri_ras_top/(.*?)(\[[0-9]+\])?$} $line -> name]} {
      error "reset_xdomain CONFIG=$cfg: unparsed line in $f: $line"
    }
    lappend regs $name
  }
  close $fh
  set regs [lsort -unique $regs]
  if {[llength $regs] > 0} {
    lappend fails "$rst reaches [llength $regs] $clk registers or synchronizer resets:"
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
  error "reset_xdomain CONFIG=$cfg: a reset enters the other domain not through a synchronizer"
}
puts "reset_xdomain CONFIG=$cfg: each reset enters the other domain only through a synchronizer"
