// ri_test_apb_clk_stop (apb_clk_stop_v/_s): APB transfers while the core clock is stopped,
// and at core clocks slower than the APB clock.
// Rule: integration chapter, Clocks and resets, Reset: "If the core clock stops while the
// core domain is out of reset, an APB transfer waits for it without a time limit"; Clock
// domains: no clock ratio is required by the logic, a slower core clock only lengthens
// the APB wait states.
// Input, both resets released, the APB clock running at the testbench's rate throughout:
// 1. core clock held low, then an APB read of STARVE_LIMIT, a write of STARVE_LIMIT = V and
//    a read of STARVE_LIMIT, each waiting 150 to 600 APB cycles (drawn) in its access
//    phase before the core clock starts again (stopped again before the next one);
// 2. the same three transfers with the core clock stopped at the falling edge after the
//    register file took the access (the access held in the core domain), V2 written;
// 3. core clock periods of about 3, 10 and 48 APB periods: writes of STARVE_LIMIT,
//    CE_THRESH and SCRUB_INTV, reads of the three and of ID.
// Expected (registers chapter: STARVE_LIMIT reset 0x10, ID 0x52490100, RW registers read
// what was written): no transfer completes while the core clock is stopped; each completes
// once it runs, with PSLVERR low and the right read data; no assertion fires (the
// simulation stops at the first that does). Race check: every transfer of 1 and 2 is
// counted as having waited through a stop, and each stop of 2 must find the access taken
// by the register file and not answered (probes of ri_test_apb_ctl), or the test fails.
class ri_test_apb_clk_stop extends ri_test_apb_base;
  int n_waited;  // transfers still waiting when the core clock started again
  int n_held;  // stops of part 2 that found the access in the core domain

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  task stopped_xfer(bit wr, bit [31:0] data, bit [31:0] exp, bit mid);
    int    hold = $urandom_range(600, 150);
    string ctx;
    ctx = {str_if(wr, "write"), str_if(!wr, "read"), " of STARVE_LIMIT, core clock stopped ",
           str_if(mid, "after the register file took it"), str_if(!mid, "before the transfer"),
           $sformatf(" for %0d APB cycles", hold)};
    if (!mid) ri_test_apb_ctl::stop_core_clock();
    start_bg(wr, REG_STARVE_LIMIT, data);
    if (mid) begin
      phase_e ph;
      wait_taken();
      ri_test_apb_ctl::stop_core_clock();
      ph = phase_now();
      if (ph == PH_CORE) n_held++;
      else ri_log::error($sformatf("%s: the stop found the %s", ctx, phase_name(ph)));
    end
    repeat (hold) @(posedge env.apb_vif.pclk);
    if (bg_done) ri_log::error({ctx, ": completed while the core clock was stopped"});
    else n_waited++;
    ri_test_apb_ctl::start_core_clock();
    wait_bg();
    if (bg_cut || bg_slverr || (!wr && bg_rdata != exp))
      ri_log::error($sformatf("%s: returned %08h%s, expected %08h", ctx, bg_rdata,
                              str_if(bg_slverr, " with PSLVERR"), exp));
    ri_log::info($sformatf("%s: completed %0d ps after its setup", ctx,
                           longint'($time) - bg_t0));
  endtask

  virtual task body();
    int unsigned half0 = ri_test_apb_ctl::core_half_ps;
    int unsigned ratio[3] = '{3, 10, 48};
    bit [31:0] v = 32'($urandom_range(8'hFF, 8'h11));
    bit [31:0] v2 = v ^ 32'hFF;
    longint t_apb;
    need_probes();
    // 1. core clock stopped before each transfer
    stopped_xfer(1'b0, 32'h0, STARVE_RESET, 1'b0);
    stopped_xfer(1'b1, v, v, 1'b0);
    stopped_xfer(1'b0, 32'h0, v, 1'b0);
    // 2. core clock stopped with the access in the register file
    stopped_xfer(1'b0, 32'h0, v, 1'b1);
    stopped_xfer(1'b1, v2, v2, 1'b1);
    stopped_xfer(1'b0, 32'h0, v2, 1'b1);
    if (n_waited != 6 || n_held != 3)
      ri_log::error($sformatf("%0d of 6 transfers waited through a stop, %0d of 3 stops %s",
                              n_waited, n_held, "held the access in the core domain"));
    // 3. core clock slower than the APB clock
    @(posedge env.apb_vif.pclk);
    t_apb = longint'($time);
    @(posedge env.apb_vif.pclk);
    t_apb = longint'($time) - t_apb;
    foreach (ratio[i]) begin
      bit [31:0] sl = 32'($urandom_range(8'hFF));
      bit [31:0] ce = 32'($urandom_range(16'hFFFF));
      bit [31:0] si = 32'($urandom_range(24'hFF_FFFF));
      string     ctx;
      // an odd offset lets the clock phases drift against each other
      ri_test_apb_ctl::core_half_ps = int'(ratio[i] * t_apb / 2 + 37);
      ctx = $sformatf("core clock period %0d ps, APB %0d ps", 2 * ri_test_apb_ctl::core_half_ps,
                      t_apb);
      repeat (2) @(posedge env.axi_vif.clk);
      env.apb.wr(REG_STARVE_LIMIT, sl);
      env.apb.wr(REG_CE_THRESH, ce);
      env.apb.wr(REG_SCRUB_INTV, si);
      start_bg(1'b0, REG_STARVE_LIMIT, 32'h0);
      wait_bg();
      if (bg_cut || bg_slverr || bg_rdata != sl)
        ri_log::error($sformatf("%s: STARVE_LIMIT read %08h, expected %08h", ctx, bg_rdata, sl));
      ri_log::info($sformatf("%s: a read takes %0d APB cycles", ctx,
                             (longint'($time) - bg_t0) / t_apb));
      expect_rd(REG_CE_THRESH, ce, ctx);
      expect_rd(REG_SCRUB_INTV, si, ctx);
      expect_rd(REG_ID, ID_RESET, ctx);
    end
    ri_test_apb_ctl::core_half_ps = half0;
    repeat (2) @(posedge env.axi_vif.clk);
    // the arbiter's limit of the test's set-up
    env.apb.wr(REG_STARVE_LIMIT, STARVE_RESET);
  endtask
endclass
