// ri_test_err_fatal_dq: a descriptor-queue parity error (fatal) while a long DMA load is
// executing. The load runs alone; once it executes, a single-shot INJ_DQ injection (one
// flipped descriptor bit) is armed and the next descriptor, a store, is fetched into the
// queue with it: its head check reports DQ_PARITY. The errors chapter (Fatal errors): the
// command processor stops issuing (no fetch, no DMA burst, no record), the executing load
// gets no record and RING_CONS stops, responses are still taken, STATUS.FATAL,
// IRQ_STATUS.FATAL and o_irq_fatal are set. The model is told that the injection landed
// on a descriptor fetched while the load executed (inject_dq with the load's ring index,
// as STATUS showed it) and predicts the rest: the DQ_PARITY report, the load's record
// taken back, nothing executed after it. Checked: the DQ_PARITY report from the command
// processor (probe) and the first-error capture, STATUS.FATAL, IRQ_STATUS and
// o_irq_fatal against the model; no AR or AW accepted later than STOP_CYC cycles after the
// report (the test's allowance for the requests already registered); the race happened
// (the load still had bursts to issue at the report); RING_CONS at the model's consumer
// index, no record of the load or the store (scoreboard); no transaction outstanding at
// the end.
class ri_test_err_fatal_dq extends ri_test_err_base;
  localparam int STOP_CYC = 16;

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    int n = (WBY == 32) ? 65536 : 16384;
    int ra;
    int rb;
    int idx;
    int n_ar_before = 0;
    int n_late = 0;
    int bursts = n / (16 * WBY);
    longint t_rep;
    longint t_load;
    bit [31:0] v;
    ri_probe_mon::err_s h[$];
    random_bus = 0;
    env.acfg.randomize_profile();
    env.acfg.rd_lat_min = 150;
    env.acfg.rd_lat_max = 200;
    ra = spm_alloc(n);
    rb = spm_region(4 * WBY);
    submit();
    wait_done();
    env.apb.wr(REG_IRQ_ENABLE, 32'((1 << IRQ_DONE) | (1 << IRQ_FATAL)));
    clear_first();
    // the long load, alone in the ring
    idx = next_idx();
    void'(load_to(ra, n));
    t_load = env.cycle();
    submit(0);
    wait_exec(tag_next - 1);
    // the next descriptor enters the queue with one flipped bit, while the load executes
    arm(INJ_TGT_DQ, 73'(1) << 40);
    env.model.inject_dq(idx);
    void'(store_from(rb, 4 * WBY));
    submit();
    // the fatal report
    for (int i = 0; i < 400; i++) begin
      env.prb.find_errs(ERR_DQ_PARITY, 0, h);
      if (h.size() != 0) break;
      repeat (20) @(posedge env.axi_vif.clk);
    end
    if (h.size() == 0) begin
      ri_log::error("no DQ_PARITY report");
      return;
    end
    t_rep = h[0].t;
    if (h[0].src != SRC_CP)
      ri_log::error($sformatf("DQ_PARITY reported by source %0d, expected CP", h[0].src));
    check_applied("descriptor queue injection");
    rd(REG_STATUS, v);
    if (!v[2]) ri_log::error($sformatf("STATUS %08h: FATAL not set", v));
    check_irq_status("descriptor queue parity");
    repeat (10) @(posedge env.axi_vif.clk);
    if (!env.irqm.level(2)) ri_log::error("o_irq_fatal not high after the fatal error");
    check_log("descriptor queue parity");
    // nothing is issued after the fatal error; the load's remaining bursts are dropped
    repeat (bursts * 200 / CFG.AXI_MAX_RD + 2000) @(posedge env.axi_vif.clk);
    foreach (env.mon.ar_log_t[i]) begin
      if (env.mon.ar_log_t[i] > t_rep + STOP_CYC) n_late++;
      else if (env.mon.ar_log_t[i] >= t_load && env.mon.ar_log_t[i] <= t_rep &&
               env.mon.ar_log_id[i] != AXI_ID_FETCH)
        n_ar_before++;
    end
    foreach (env.mon.wr_log[i])
      if (env.mon.wr_log[i].t_aw > t_rep + STOP_CYC) n_late++;
    ri_log::info($sformatf("DQ_PARITY at cycle %0d: %0d of %0d load bursts issued before it",
                           t_rep, n_ar_before, bursts));
    if (n_ar_before >= bursts)
      ri_log::error("race not provoked: the load had issued every burst before the report");
    if (n_late != 0)
      ri_log::error($sformatf("%0d AR/AW accepted more than %0d cycles after the fatal error",
                              n_late, STOP_CYC));
    rd(REG_RING_CONS, v);
    if (v[15:0] != env.model.cons[15:0])
      ri_log::error($sformatf("RING_CONS %0d after the fatal error, model expects %0d", v[15:0],
                              env.model.cons));
    env.sb.expect_fatal = env.model.fatal;
  endtask
endclass
