// ri_test_apb_rst_rd (apb_rst_rd_v/_s): an APB reset alone cuts a register read.
// Rule: integration chapter, Clocks and resets, Reset: either reset may be asserted alone;
// APB reset alone clears only the APB front end and the CDCs, register values are kept.
// Input: CE_THRESH = 0x1234 and SCRUB_INTV = 0x4321 are written, an APB read of ID is
// started, and PRESETn falls 200 ps into the core cycle after the register file took the
// access (the APB manager is reset with it and abandons the read); it stays low for 1 to 5
// APB cycles (drawn), is released, and after 40 APB cycles CE_THRESH, SCRUB_INTV, ID and
// CE_THRESH are read. Then the assertion point is swept over the whole access in steps of
// STEP_PS from its setup phase to its PREADY (length measured on an undisturbed read),
// with fresh values written to CE_THRESH and SCRUB_INTV before each cut read.
// Expected (registers chapter: ID 0x52490100, RW registers return what was written):
// every read after the reset completes with PSLVERR low and returns its own register's
// value, and no assertion fires (the simulation stops at the first that does).
// Race check: for each cut the probes give where the access was when PRESETn fell
// (ri_test_apb_base phases); the directed cut must find it in the core domain (taken by
// the register file, not answered), and the sweep must have cut it at least once in each
// of the three phases of the access, or the test fails.
class ri_test_apb_rst_rd extends ri_test_apb_base;
  localparam int STEP_PS = 433;

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  // One cut read of ID; at_ps < 0: at the directed point, else at_ps after the setup phase.
  task cut_read(longint at_ps, bit [31:0] ce, bit [31:0] si, output phase_e ph);
    int    hold = $urandom_range(5, 1);
    string ctx;
    env.apb.wr(REG_CE_THRESH, ce);
    env.apb.wr(REG_SCRUB_INTV, si);
    start_bg(1'b0, REG_ID, 32'h0);
    if (at_ps < 0) wait_taken();
    else #(at_ps);
    ph = phase_now();
    ctx = $sformatf("read of ID cut %0d ps after its setup (%s), reset held %0d APB cycles",
                    longint'($time) - bg_t0, phase_name(ph), hold);
    n_phase[ph]++;
    ri_log::info(ctx);
    apb_reset(hold);
    wait_bg();
    if (ph != PH_DONE && !bg_cut) ri_log::error({ctx, ": the read was not abandoned"});
    repeat (40) @(posedge env.apb_vif.pclk);
    expect_rd(REG_CE_THRESH, ce, ctx);
    expect_rd(REG_SCRUB_INTV, si, ctx);
    expect_rd(REG_ID, ID_RESET, ctx);
    expect_rd(REG_CE_THRESH, ce, ctx);
  endtask

  virtual task body();
    phase_e ph;
    longint len;
    need_probes();
    // directed: the input of the rule
    cut_read(-1, 32'h1234, 32'h4321, ph);
    if (ph != PH_CORE)
      ri_log::error($sformatf("directed cut found the %s, not the access in the core domain",
                              phase_name(ph)));
    // length of an undisturbed read of ID
    start_bg(1'b0, REG_ID, 32'h0);
    wait_bg();
    len = longint'($time) - bg_t0;
    if (bg_cut || bg_slverr || bg_rdata != ID_RESET)
      ri_log::error($sformatf("undisturbed read of ID returned %08h slverr %0b", bg_rdata,
                              bg_slverr));
    ri_log::info($sformatf("undisturbed read of ID: %0d ps from setup to completion", len));
    for (longint at = 0; at < len; at += STEP_PS) begin
      bit [31:0] ce = 32'($urandom_range(16'hFFFF, 1));
      bit [31:0] si = 32'($urandom_range(24'hFF_FFFF, 24'h1_0000));  // never equal to ce
      cut_read(at, ce, si, ph);
    end
    report_phases("APB resets during a read of ID");
  endtask
endclass
