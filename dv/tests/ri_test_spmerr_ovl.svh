// ri_test_spmerr_ovl: an uncorrectable scratchpad word read by the earlier command's
// post-processor during command overlap (compute dataflow chapter, Command overlap;
// errors chapter, Two commands in flight: a scratchpad report naming a post-processor
// port in info[19:16] belongs to the earlier command while it is in flight).
// Command A: a resident INT8 1x1 convolution with an INT8 residual add; command B: an
// independent resident INT8 1x1 convolution with wait_prev = 0. Their operands are loaded
// first; then the last word of A's residual tensor (read by A's post-processor on its
// last pixel group, after B has started) gets two data bits of sub-word 0 flipped by the
// scratchpad injection; the model follows the word into the post-processor's residual
// read (requester VPP_RD) and charges the report to A.
// Checked:
//  * the race: the post-processor read's report (SPM_UE, source SPM, requester VPP_RD)
//    is on the unit's report output after B is the executing command (probe of the
//    command processor's current tag) and before A's record is handed to the writer;
//  * A's record against the model: POISONED, SPM_UE, the word's address and requester
//    VPP_RD in err_info (the model must predict these), its poison count; the capture
//    against the model;
//  * B's record as the model predicts it (OK: none of its reads met the word);
//  * both outputs against the model (A's lanes that take the poisoned residual carry
//    WPOISON).
class ri_test_spmerr_ovl extends ri_test_err_base;
  localparam int unsigned PORT_VPP_RD = 6;  // SPM_P_VPP_RD

  longint t_cur_b;  // first cycle B is the executing command
  bit     watch;

  function new(ri_env e, string n);
    super.new(e, n);
    max_cycles = 2000000;
  endfunction

  function ri_layer conv(int h, int w, int c, int m, bit res);
    ri_layer l = conv1x1(h, w, c, m);
    l.residual_en = res;
    return l;
  endfunction

  task watch_tag(int tag);
    t_cur_b = -1;
    while (watch) begin
      @(posedge env.axi_vif.clk);
      if (t_cur_b < 0 && env.irq_vif.p_cur_tag === 16'(tag)) t_cur_b = env.cycle();
    end
  endtask

  virtual task body();
    int                                 hw = (WBY == 32) ? 8 : 4;
    int                                 ch = (WBY == 32) ? 64 : 16;
    ri_layer                            la = conv(hw, hw, ch, ch, 1);
    ri_layer                            lb = conv(hw, hw, ch, ch, 0);
    bit                 [DESC_BITS-1:0] da;
    bit                 [DESC_BITS-1:0] db;
    int                                 bad;
    int                                 ia;
    int                                 ib;
    int                                 ka;
    int                                 kb;
    ri_probe_mon::err_s                 reps                         [$];
    longint                             t_rep = -1;
    longint                             t_rec_a;
    int                                 n_rep = 0;
    spm_next = 0;
    la       = queue_feat(la, ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_SIGMOID, 0);
    da       = pending.pop_back();
    void'(pending_irq.pop_back());
    lb.wait_prev = 0;
    lb           = queue_feat(lb, ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_SIGMOID, 0);
    db           = pending.pop_back();
    void'(pending_irq.pop_back());
    submit();
    wait_done();
    // the last word of A's residual tensor, planted uncorrectable
    bad = (la.res_base + la.out_h * la.out_row_pitch - 1) / WBY * WBY;
    plant(bad, 73'h3);
    clear_first();
    // the two compute commands back to back
    ia = next_idx();
    add(da);
    ib = next_idx();
    add(db);
    env.prb.clear();
    watch = 1;
    fork
      watch_tag(lb.tag);
    join_none
    submit();
    ka = rec_k(ia);
    kb = rec_k(ib);
    if (env.model.exp_cpl[ka].rec.status != CPL_POISONED)
      ri_log::error($sformatf(
                    "the model predicts A status %0d, not POISONED: the planted %s",
                    env.model.exp_cpl[ka].rec.status,
                    "word reaches no output"
                    ));
    if (env.model.exp_cpl[kb].rec.status != CPL_OK)
      ri_log::error($sformatf(
                    "the model predicts B status %0d, not OK", env.model.exp_cpl[kb].rec.status));
    if (int'(env.model.exp_cpl[ka].rec.err_class) != ERR_SPM_UE ||
        {env.model.exp_cpl[ka].rec.err_addr_hi, env.model.exp_cpl[ka].rec.err_addr_lo} !=
        40'(bad) || int'(env.model.exp_cpl[ka].rec.err_info[19:16]) != PORT_VPP_RD)
      ri_log::error($sformatf("the model predicts A class %0d info %08h, not SPM_UE from VPP_RD",
                              env.model.exp_cpl[ka].rec.err_class,
                              env.model.exp_cpl[ka].rec.err_info));
    wait_done();
    watch = 0;
    // the report and the race
    env.prb.find_errs(ERR_SPM_UE, 0, reps);
    foreach (reps[i]) begin
      n_rep++;
      ri_log::info($sformatf(
                   "SPM_UE at %0d: source %0d address %05h info %08h",
                   reps[i].t,
                   reps[i].src,
                   reps[i].addr,
                   reps[i].info
                   ));
      if (reps[i].addr == longint'(bad) && t_rep < 0) t_rep = reps[i].t;
      if (reps[i].addr != longint'(bad) || reps[i].src != SRC_SPM ||
          int'(reps[i].info[19:16]) != PORT_VPP_RD)
        ri_log::error($sformatf(
                      "report at %05h source %0d requester %0d: expected %05h %0d %0d",
                      reps[i].addr,
                      reps[i].src,
                      reps[i].info[19:16],
                      bad,
                      SRC_SPM,
                      PORT_VPP_RD
                      ));
    end
    if (n_rep != 1) ri_log::error($sformatf("%0d SPM_UE reports, expected 1", n_rep));
    t_rec_a = env.prb.rec_time(la.tag);
    $display("PROBE spmerr_ovl b_executing=%0d report=%0d a_record=%0d", t_cur_b, t_rep, t_rec_a);
    if (t_rep < 0 || t_cur_b < 0 || t_rec_a < 0)
      ri_log::error("race not seen: the report, B's start or A's record is missing");
    else if (!(t_rep >= t_cur_b && t_rep < t_rec_a))
      ri_log::error($sformatf(
                    {
                      "race not seen: the report (%0d) is not between B's start ",
                      "(%0d) and A's record (%0d)"
                    },
                    t_rep,
                    t_cur_b,
                    t_rec_a
                    ));
    check_case("overlap, earlier command", ia, CPL_POISONED, ERR_SPM_UE);
    check_case("overlap, later command", ib, CPL_OK, -1);
    // the report came with B dispatched (the race above): it carries B's tag
    if (t_rep >= 0 && t_cur_b >= 0 && t_rep >= t_cur_b) env.model.reps_tag(ia, lb.tag);
    check_log_case("overlap", ERR_SPM_UE, SRC_SPM);
    // outputs against the model
    store_blob(la.out_base, la.out_h * la.out_row_pitch);
    store_blob(lb.out_base, lb.out_h * lb.out_row_pitch);
    submit();
    wait_done();
  endtask
endclass
