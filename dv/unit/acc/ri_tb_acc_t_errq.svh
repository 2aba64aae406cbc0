// t_errq: the uncorrectable-error report queue filled by two paths at once (accumulator
// chapter, Error report queue), every accumulator write injected with two flips
// (inj_every), groups back to back over every entry, a drain request every cycle, update
// and drain errors allowed in one cycle, groups held six cycles after the queue's hold
// rises (the longest reaction the unit allows):
//   phase 1: W4A8, every group a gend group: each fold reads a sum word written with the
//            flips (fold report) while the other bank's sums drain (drain report);
//   phase 2: INT8: each update reads a partial written with the flips (update report)
//            beside the drain of the other bank;
//   then clean traffic with injection off.
// Every report the model predicts must leave in the reference queue's order with its
// address, syndrome and word index and the lost flag clear; the test requires that fold
// and drain reports queued behind older ones, that the queue held more reports than the
// hold threshold and that groups waited for the hold.
class ri_tb_acc_t_errq extends ri_tb_acc_harness;
  localparam int unsigned HOLD_THR = 5;  // ri_acc_errq: DEPTH 32 - (2 * 6 + 4 + 9) - 2

  function new(input virtual ri_tb_acc_if v);
    super.new(v, "errq");
  endfunction

  virtual task run();
    int unsigned npg;
    int unsigned q_fold;
    int unsigned q_drn;
    int unsigned ue1;
    npg       = SENSOR ? 40 : 12;
    hold_lim  = 6;
    both_ok   = 1'b1;
    cp_spread = 1'b1;
    vpp_fast  = 1'b1;
    // phase 1: folds and drains
    i4_on       = 1'b1;
    i4_gend_pct = 100;
    i4_null_pct = 0;
    i4_spec_pct = 0;
    i4_scp_pct  = 0;
    set_inj(1'b1, 1'b1, INJ_ACC, two_flips());
    idle_cycles(3);
    cp_on      = 1'b1;
    cp_pg_left = npg;
    settle();
    q_fold = n_err_q_fold;
    q_drn  = n_err_q_drn;
    ue1    = n_ue_exp;
    require(q_fold >= 20, "20 fold reports queued behind older reports");
    require(q_drn >= 20, "20 drain reports queued behind older reports (phase 1)");
    require(err_pend_max > HOLD_THR + 2, "more reports queued than the hold threshold");
    require(n_held > 0, "groups held by the report queue's hold (phase 1)");
    // phase 2: updates and drains
    set_inj(1'b0, 1'b0, INJ_NONE, '0);
    idle_cycles(3);
    i4_on = 1'b0;
    set_inj(1'b1, 1'b1, INJ_ACC, two_flips());
    idle_cycles(3);
    cp_pg_left = npg;
    settle();
    require(n_err_queued - q_fold - q_drn > 20, "20 update reports queued (phase 2)");
    require(n_err_q_drn - q_drn >= 20, "20 drain reports queued behind older reports (phase 2)");
    require(n_ue_exp - ue1 > 40, "uncorrectable reads in phase 2");
    // clean traffic
    set_inj(1'b0, 1'b0, INJ_NONE, '0);
    idle_cycles(3);
    cp_pg_left = 4;
    settle();
    require(n_err_seen == n_ue_exp, "every predicted report seen");
    require(n_inj_exp == n_inj_seen, "one o_inj_done per injected write");
  endtask
endclass
