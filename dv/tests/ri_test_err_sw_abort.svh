// ri_test_err_sw_abort: software abort (CTRL.SW_ABORT) at the top level.
// 1. During compute: a dense 1x1 convolution long enough to outlast the register write
//    is started; once STATUS shows it executing, SW_ABORT is written: the record is
//    ABORTED with class SW_ABORT, one flush pulse is seen (probe) while the command runs.
// 2. During DMA: a long load under a slow bus is aborted the same way; its region is
//    undefined afterwards; the next command (a store of another region) completes OK.
// 3. While idle: SW_ABORT is ignored (no record, no error captured, STATUS clean).
// The probe also checks that the abort pulse reached the core while the command was busy.
// The model is told which command is aborted (sw_abort) and predicts its record, the
// capture and the undefined outputs.
class ri_test_err_sw_abort extends ri_test_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  task abort_now(int tag, string what);
    longint t0;
    wait_exec(tag);
    t0 = env.cycle();
    env.apb.wr(REG_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_SW_ABORT)));
    repeat (20) @(posedge env.axi_vif.clk);
    if (env.prb.sw_abort_t.size() == 0 || env.prb.sw_abort_t[$] < t0)
      ri_log::error({what, ": no software-abort pulse seen in the core"});
    else if (env.prb.busy_fall_t.size() != 0 && env.prb.busy_fall_t[$] >= t0 &&
             env.prb.busy_fall_t[$] < env.prb.sw_abort_t[$])
      ri_log::error({what, ": the command finished before the abort reached the core"});
  endtask

  virtual task body();
    ri_layer l;
    int cidx;
    int didx;
    int nf0;
    int n = (WBY == 32) ? 32768 : 8192;
    int ra;
    bit [31:0] v;
    bit [DESC_BITS-1:0] cmp;
    longint t0;
    // ---- 1. compute
    l = (WBY == 32) ? conv1x1(16, 16, 128, 64) : conv1x1(8, 8, 32, 16);
    l = queue_layer_x(l, ri_gen_wmat::SP_DENSE, 0);
    cidx = next_idx() - 1;
    cmp = pending.pop_back();
    void'(pending_irq.pop_back());
    submit();
    wait_done();
    clear_first();
    add(cmp);
    nf0 = env.prb.flush_t.size();
    t0 = env.cycle();
    env.model.sw_abort(cidx);
    submit();
    abort_now(l.tag, "compute");
    wait_done();
    check_case("abort during compute", cidx, CPL_ABORTED, ERR_SW_ABORT);
    check_log_case("abort during compute", ERR_SW_ABORT, SRC_CP);
    if (env.prb.flush_t.size() - nf0 != 1)
      ri_log::error($sformatf("abort during compute: %0d flush pulses, expected 1",
                              env.prb.flush_t.size() - nf0));
    // ---- 2. DMA under a slow bus
    env.acfg.rd_lat_min = 150;
    env.acfg.rd_lat_max = 200;
    env.acfg.r_gap_pct = 30;
    spm_next = (spm_next + 4095) / 4096 * 4096;
    ra = spm_region(4096);
    submit();
    wait_done();
    clear_first();
    didx = next_idx();
    begin
      int a = spm_alloc(n);
      void'(load_to(a, n));
      env.model.sw_abort(didx);
      submit();
      abort_now(tag_next - 1, "DMA");
    end
    wait_done();
    check_case("abort during DMA", didx, CPL_ABORTED, ERR_SW_ABORT);
    check_log_case("abort during DMA", ERR_SW_ABORT, SRC_CP);
    void'(store_from(ra, 4096));
    submit();
    wait_done();
    // ---- 3. idle
    clear_first();
    env.apb.wr(REG_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_SW_ABORT)));
    repeat (200) @(posedge env.axi_vif.clk);
    rd(REG_ERR_FIRST0, v);
    if (v[0]) ri_log::error($sformatf("ERR_FIRST0 %08h after an idle software abort", v));
    rd(REG_STATUS, v);
    if (v[2:0] != 0) ri_log::error($sformatf("STATUS %08h after an idle software abort", v));
    check_log("idle software abort");
    void'(store_from(ra, 1024));
    submit();
    wait_done();
    check_irq_status("software abort");
  endtask
endclass
