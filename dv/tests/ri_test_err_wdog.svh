// ri_test_err_wdog: response watchdogs and hung buses (+PART=rd|fetch|cpl|hung|hung_fetch).
// WDOG_RD and WDOG_WR are set to WDOG cycles; the memory agent withholds one response:
//   rd          the third read burst of a load (the second on LOAD0: a task's bursts
//               alternate from LOAD0), for 3*WDOG cycles: LOAD0 reports TIMEOUT (source
//               AXI, address of the withheld burst, info[8] = 0 and the ID), the load
//               aborts (ABORTED, TIMEOUT), the late data is accepted and dropped, the
//               record follows, the next command runs.
//   fetch       the fetch of a descriptor, for 3*WDOG cycles: TIMEOUT of the fetch ID
//               (address 0, ID 0) is logged, no command aborts, the descriptor executes
//               when it arrives.
//   cpl         the B of a completion record, for 3*WDOG cycles (WDOG_WR): TIMEOUT of the
//               record ID (info[8] = 1, ID 1) is logged, no command aborts, the consumer
//               index advances when the B arrives.
//   hung        a load burst withheld for good with DRAIN_LIMIT = 2*WDOG: TIMEOUT aborts
//               the load, the drain passes the limit: HUNG (fatal), STATUS.FATAL,
//               IRQ_STATUS.FATAL and o_irq_fatal; the load and the command after it get no
//               record and RING_CONS stops. The response is released at the end (the
//               block keeps accepting responses).
//   hung_fetch  a descriptor fetch withheld for good: after its TIMEOUT the wait passes
//               DRAIN_LIMIT: HUNG, fatal as above.
// The limits go to the model with the registers (set_limits); it predicts each case from
// the hold rules (records, the records a fatal error prevents, consumer index, capture
// and interrupt status); the test checks that the model's prediction is the case it
// provokes and compares the block with it.
class ri_test_err_wdog extends ri_test_err_base;
  localparam int WDOG = 1000;
  string part = "rd";

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("PART=%s", part));
  endfunction

  // Latencies well inside the watchdog: at most 120 cycles, light backpressure.
  function void bus();
    env.acfg.randomize_profile();
    env.acfg.rd_lat_min = 2;
    env.acfg.rd_lat_max = 120;
    env.acfg.wr_lat_min = 2;
    env.acfg.wr_lat_max = 120;
    if (env.acfg.r_gap_pct > 20) env.acfg.r_gap_pct = 20;
    if (env.acfg.b_gap_pct > 20) env.acfg.b_gap_pct = 20;
  endfunction

  task check_fatal(int idx_stop);
    bit [31:0] v;
    ri_log::info("waiting for the fatal error");
    for (int i = 0; i < 400; i++) begin
      rd(REG_STATUS, v);
      if (v[2]) break;
      repeat (40) @(posedge env.apb_vif.pclk);
    end
    if (!v[2]) ri_log::error($sformatf("STATUS %08h: FATAL never set", v));
    rd(REG_IRQ_STATUS, v);
    if (!v[IRQ_FATAL]) ri_log::error($sformatf("IRQ_STATUS %08h without FATAL", v));
    repeat (10) @(posedge env.axi_vif.clk);
    if (!env.irqm.level(2)) ri_log::error("o_irq_fatal not high after the fatal error");
    begin
      ri_probe_mon::err_s h[$];
      env.prb.find_errs(ERR_HUNG, 0, h);
      if (h.size() == 0) ri_log::error("no HUNG report seen on any unit's error output");
      else env.ecov.sample_err(ERR_HUNG, h[0].src, policy, -1);
    end
    // nothing further completes
    repeat (2000) @(posedge env.axi_vif.clk);
    rd(REG_RING_CONS, v);
    if (v[15:0] != 16'(idx_stop))
      ri_log::error($sformatf("RING_CONS %0d after the fatal error, expected %0d", v[15:0],
                              idx_stop));
    if (env.model.cons != idx_stop || !env.model.fatal)
      ri_log::error($sformatf("model: consumer index %0d fatal %0d, expected %0d and fatal",
                              env.model.cons, env.model.fatal, idx_stop));
    // the withheld response arrives: the block still accepts it
    env.errs.release_all();
    repeat (3000) @(posedge env.axi_vif.clk);
  endtask

  virtual task body();
    int n = (WBY == 32) ? 16384 : 2048;
    int ra;
    int rb;
    int idx;
    longint ea;
    bit [31:0] v;
    random_bus = 0;
    bus();
    ra = spm_region(n);
    rb = spm_region(n);
    submit();
    wait_done();
    set_limits(WDOG, WDOG, (part inside {"hung", "hung_fetch"}) ? 2 * WDOG : 65536);
    clear_first();
    case (part)
      "rd": begin
        int ru;
        idx = next_idx();
        ea = load_to(ra, n);
        ru = env.errs.add_rd_rule(AXI_ID_LOAD0, ea & ~longint'(WBY - 1), ea + n, 1,
                                  ri_err_map::BEAT_ALL, 2'b00, '0, 3 * WDOG);
        void'(store_from(rb, n));
        submit();
        wait_done();
        if (env.errs.rules[ru].fired != 1) ri_log::error("withheld burst never requested");
        else begin
          ri_err_map::fire_s f = env.errs.fires[env.errs.fires.size() - 1];
          ri_bus_faults::burst_s bl[$];
          // the withheld burst must be the load's third as the model cuts them
          env.model.bus.split(ea, n, bl);
          if (bl.size() < 3 || f.addr != bl[2].addr || f.id != AXI_ID_LOAD0)
            ri_log::error($sformatf({"read watchdog: withheld burst %010h ID %0d, the ",
                                     "model's third burst is %010h on LOAD0"}, f.addr, f.id,
                                    (bl.size() < 3) ? 0 : bl[2].addr));
          check_case("read watchdog", idx, CPL_ABORTED, ERR_TIMEOUT);
        end
        check_log_case("read watchdog", ERR_TIMEOUT, SRC_AXI);
      end
      "fetch", "hung_fetch": begin
        longint da;
        bit hung = (part == "hung_fetch");
        if (hung) env.apb.wr(REG_IRQ_ENABLE, 32'((1 << IRQ_DONE) | (1 << IRQ_FATAL)));
        void'(store_from(ra, n));  // runs while the next descriptor's fetch is withheld
        idx = next_idx();
        da = ring_base + 64 * (idx & ((1 << ring_log2) - 1));
        void'(env.errs.add_rd_rule(AXI_ID_FETCH, da, da, 0, ri_err_map::BEAT_ALL, 2'b00, '0,
                                   hung ? ri_err_map::HOLD_FOREVER : 3 * WDOG));
        void'(store_from(rb, n));
        submit();
        if (hung) check_fatal(idx);
        else begin
          wait_done();
          check_case("fetch watchdog", idx, CPL_OK, ERR_NONE);
        end
        check_log_case("fetch watchdog", ERR_TIMEOUT, SRC_AXI);
      end
      "cpl": begin
        idx = next_idx();
        void'(store_from(ra, 1024));
        void'(env.errs.add_wr_rule(AXI_ID_CPL, slot(idx), slot(idx), 0, 2'b00, 3 * WDOG));
        void'(store_from(rb, 1024));
        submit();
        wait_done();
        check_case("record watchdog", idx, CPL_OK, ERR_NONE);
        check_case("record watchdog, next command", idx + 1, CPL_OK, ERR_NONE);
        check_log_case("record watchdog", ERR_TIMEOUT, SRC_AXI);
      end
      "hung": begin
        env.apb.wr(REG_IRQ_ENABLE, 32'((1 << IRQ_DONE) | (1 << IRQ_FATAL)));
        idx = next_idx();
        ea = load_to(ra, n);
        void'(env.errs.add_rd_rule(-1, ea & ~longint'(WBY - 1), ea + n, 2, ri_err_map::BEAT_ALL,
                                   2'b00, '0, ri_err_map::HOLD_FOREVER));
        void'(store_from(rb, n));
        submit();
        check_fatal(idx);
        check_log_case("hung drain", ERR_TIMEOUT, SRC_AXI);
        rd(REG_ERR_FIRST0, v);
        if (!v[1]) ri_log::error($sformatf("ERR_FIRST0 %08h: MULTI not set by the HUNG report", v));
      end
      default: ri_log::error({"unknown +PART=", part});
    endcase
    check_irq_status({"watchdog ", part});
  endtask
endclass
