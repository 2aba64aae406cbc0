// ri_test_err_secded: SECDED at the top level through the injection registers.
// Scratchpad (INJ target 1, sub-word 0 of a one-word DMA load):
//   single bit: a store of the word returns the loaded data (corrected), CE_SPM = 1,
//     IRQ_STATUS.CE and o_irq_ce (CE_THRESH 1), cleared by W1C;
//   threshold: CE_THRESH = 2 after ERR_CLEAR.CE: the first correction leaves CE clear,
//     the second sets it;
//   double bit: the store carries the word as stored (two data bits flipped) with WPOISON
//     on its lane, record POISONED, class SPM_UE, one poisoned lane; first-error capture
//     SPM_UE from SPM at the word's byte address, sub-word 0; CE_SPM unchanged; a second
//     store of the word returns it poisoned and reports nothing new.
// Accumulator (INJ target 2, word 0 = row 0, lane 0 of the next entry write) on a layer
// with one tile holding one weight, so entry 0 is written once and read once by the drain
// (no forwarding can hide the word):
//   single bit: outputs exact (model), CE_ACC = 1;
//   double bit: record POISONED, class ACC_UE, capture ACC_UE from ACC with word 0 in
//     info[7:0]; the output lane of pixel 0, channel 0 is poisoned (WPOISON on the store,
//     that byte's value undefined), every other output exact.
// The model is told every injection (plant, inject_acc) and predicts the stores, records,
// captures, CE_SPM, CE_ACC and IRQ_STATUS.CE; the test checks that each prediction is the
// case it provokes (status, class, capture class and source) and compares the block with it.
class ri_test_err_secded extends ri_test_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  // CE_SPM or CE_ACC against the model's counter; exp is the count the test provokes (a
  // check of the stimulus: the model must predict it).
  task ce_count(bit [11:0] reg_a, int exp, string what);
    bit [31:0] v;
    longint    mv = (reg_a == REG_CE_SPM) ? env.model.ce_spm : env.model.ce_acc;
    if (mv != longint'(exp))
      ri_log::error($sformatf("%s: the model predicts %s %0d, the test provokes %0d", what,
                              (reg_a == REG_CE_SPM) ? "CE_SPM" : "CE_ACC", mv, exp));
    rd(reg_a, v);
    if (longint'(v) != mv)
      ri_log::error($sformatf("%s: counter %0d, the model expects %0d", what, v, mv));
  endtask

  // IRQ_STATUS.CE and o_irq_ce against the model's event; exp as for ce_count.
  task ce_irq(bit exp, string what);
    bit [31:0] v;
    bit        me = env.model.elog.ev_ce;
    repeat (10) @(posedge env.axi_vif.clk);
    if (me != exp)
      ri_log::error($sformatf("%s: the model predicts IRQ_STATUS.CE %0d, the test provokes %0d",
                              what, me, exp));
    rd(REG_IRQ_STATUS, v);
    if (v[IRQ_CE] != me)
      ri_log::error($sformatf("%s: IRQ_STATUS %08h, the model expects CE %0d", what, v, me));
    if (env.irqm.level(1) != me)
      ri_log::error($sformatf("%s: o_irq_ce %0d, the model expects %0d", what, env.irqm.level(1),
                              me));
  endtask

  task clear_ce();
    env.apb.wr(REG_ERR_CLEAR, 32'h2);
    env.apb.wr(REG_IRQ_STATUS, 32'(1 << IRQ_CE));
    env.model.clear_ce();
    env.model.elog.ev_ce = 0;
  endtask

  virtual task body();
    int area;
    int idx;
    longint ea;
    ri_layer l;
    bit [31:0] v;
    area = spm_region(16 * WBY);
    submit();
    wait_done();
    env.apb.wr(REG_IRQ_ENABLE, 32'((1 << IRQ_DONE) | (1 << IRQ_CE)));
    env.sb.expect_ce = 1;
    clear_ce();
    clear_first();
    // ---- scratchpad, single bit
    plant(area, 73'(1) << 5);
    void'(store_from(area, WBY));
    submit();
    wait_done();
    ce_count(REG_CE_SPM, 1, "scratchpad single bit");
    ce_irq(1, "scratchpad single bit, threshold 1");
    env.apb.wr(REG_IRQ_STATUS, 32'(1 << IRQ_CE));
    env.model.elog.ev_ce = 0;
    ce_irq(0, "after W1C of IRQ_STATUS.CE");
    // ---- threshold 2
    env.apb.wr(REG_CE_THRESH, 2);
    env.model.set_ce_thresh(2);
    clear_ce();
    plant(area + WBY, 73'(1) << 40);
    void'(store_from(area + WBY, WBY));
    submit();
    wait_done();
    ce_count(REG_CE_SPM, 1, "threshold, first correction");
    ce_irq(0, "threshold 2, count 1");
    plant(area + 2 * WBY, 73'(1) << 68);  // a check bit
    void'(store_from(area + 2 * WBY, WBY));
    submit();
    wait_done();
    ce_count(REG_CE_SPM, 2, "threshold, second correction");
    ce_irq(1, "threshold 2, count 2");
    rd(REG_ERR_FIRST0, v);
    if (v[0]) ri_log::error($sformatf("ERR_FIRST0 %08h: corrected errors are not reports", v));
    // ---- scratchpad, double bit
    clear_ce();
    env.apb.wr(REG_CE_THRESH, 1);
    env.model.set_ce_thresh(1);
    plant(area + 3 * WBY, 73'h3);
    idx = next_idx();
    ea = store_from(area + 3 * WBY, WBY);
    submit();
    wait_done();
    check_case("scratchpad double bit", idx, CPL_POISONED, ERR_SPM_UE);
    check_log_case("scratchpad double bit", ERR_SPM_UE, SRC_SPM);
    ce_count(REG_CE_SPM, 0, "scratchpad double bit");
    // the word is stored poisoned now: read again, poisoned, no new report (model)
    clear_first();
    void'(store_from(area + 3 * WBY, WBY));
    submit();
    wait_done();
    rd(REG_ERR_FIRST0, v);
    if (v[0]) ri_log::error($sformatf("ERR_FIRST0 %08h: a poisoned word read again reported", v));
    check_log("poisoned word read again");
    // ---- accumulator, single then double bit
    for (int dbl = 0; dbl < 2; dbl++) begin
      int cidx;
      spm_next = (spm_next + 4095) / 4096 * 4096;
      l = (WBY == 32) ? conv1x1(4, 4, 4, 4) : conv1x1(2, 2, 4, 4);
      l = queue_layer_x(l, ri_gen_wmat::SP_SINGLE, 0);
      cidx = next_idx() - 1;
      begin
        bit [DESC_BITS-1:0] cmp = pending.pop_back();
        void'(pending_irq.pop_back());
        submit();
        wait_done();
        clear_ce();
        clear_first();
        arm(INJ_TGT_ACC, dbl ? (73'h3 << 3) : (73'h1 << 3));
        env.model.inject_acc(dbl ? (40'h3 << 3) : (40'h1 << 3));
        add(cmp);
      end
      submit();
      wait_done();
      check_applied("accumulator injection");
      if (!dbl) begin
        ce_count(REG_CE_ACC, 1, "accumulator single bit");
        rd(REG_ERR_FIRST0, v);
        if (v[0]) ri_log::error($sformatf("ERR_FIRST0 %08h after a corrected word", v));
      end else begin
        cpl_rec_t r;
        check_case("accumulator double bit", cidx, CPL_POISONED, ERR_ACC_UE);
        if (written_rec(env.model.exp_cpl[rec_k(cidx)].cmd, r) && r.poison_count == 0)
          ri_log::error("accumulator double bit: record counts no poisoned lane");
        check_log_case("accumulator double bit", ERR_ACC_UE, SRC_ACC);
        ce_count(REG_CE_ACC, 0, "accumulator double bit");
      end
      ea = store_from(l.out_base, l.out_h * l.out_row_pitch);
      submit();
      wait_done();
    end
    check_irq_status("SECDED");
  endtask
endclass
