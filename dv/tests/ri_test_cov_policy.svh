// ri_test_cov_policy: each data-error class whose ERR_POLICY bit is the only one set
// aborts the executing command (errors chapter, Data errors), and a class whose bit is
// clear still poisons and continues. The model takes ERR_POLICY with the register and
// predicts each record and the capture; the test checks that the prediction is the case
// it provokes and compares the block with it. Outputs of aborted commands undefined.
//   +PART=rpoison: ERR_POLICY = RPOISON. A load whose beat carries RPOISON on one lane
//     aborts (ABORTED, RPOISON, err_addr the beat address, the burst's load ID in
//     err_info[7:4]); a load meeting SLVERR completes POISONED, RD_BUS; a store
//     afterwards OK.
//   +PART=spm_ue: ERR_POLICY = SPM_UE. A word stored with two data bits flipped
//     (scratchpad injection) read by a DMA store aborts it (ABORTED, SPM_UE at the word);
//     the same for a 1x1 convolution whose first input word is planted (the model
//     follows the word into the window fill's reads: record and capture against the
//     model, which must name the word and requester WIN); a store of a clean region
//     afterwards OK.
//   +PART=acc_ue: ERR_POLICY = ACC_UE. A 1x1 convolution with one weight, so accumulator
//     entry 0 is written once and read once by the drain, with two data bits of word 0 of
//     its entry write flipped (accumulator injection, handed to the model): ABORTED,
//     ACC_UE, first-error capture from ACC with word 0 in info[7:0]; the same layer
//     again without injection against the model.
class ri_test_cov_policy extends ri_test_err_base;
  string part = "rpoison";

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("PART=%s", part));
  endfunction

  // A layer whose operands are loaded (submitted and done); its compute descriptor is
  // returned, not queued.
  task layer_loaded(ri_layer l, ri_gen_wmat::sparsity_e sp, output ri_layer lo,
                    output bit [DESC_BITS-1:0] cmp);
    spm_next = (spm_next + 4095) / 4096 * 4096;
    lo       = queue_layer_x(l, sp, 0);
    cmp      = pending.pop_back();
    void'(pending_irq.pop_back());
    submit();
    wait_done();
  endtask

  task part_rpoison();
    int     n = (WBY == 32) ? 4096 : 1024;
    int     ra = spm_region(n);
    int     rb;
    int     idx;
    longint ea;
    longint pa;
    longint ba;
    submit();
    wait_done();
    set_policy(1 << 1);
    clear_first();
    // RPOISON on lane 0 of beat 5: abort
    rb  = spm_alloc(n);
    idx = next_idx();
    ea  = load_to(rb, n);
    pa  = (ea & ~longint'(WBY - 1)) + 5 * WBY;
    env.errs.add_rd(pa, pa + 7, AXI_RESP_OKAY, 1);
    submit();
    wait_done();
    check_case("RPOISON, policy RPOISON", idx, CPL_ABORTED, ERR_RPOISON);
    check_log_case("RPOISON, policy RPOISON", ERR_RPOISON, SRC_DMA);
    // SLVERR on one beat: the RD_BUS bit is clear, the load completes POISONED (model)
    clear_first();
    idx = next_idx();
    ea  = load_to(ra, n);
    ba  = (ea & ~longint'(WBY - 1)) + 9 * WBY;
    env.errs.add_rd(ba, ba, AXI_RESP_SLVERR, 0);
    void'(store_from(ra, n));
    submit();
    wait_done();
    check_case("SLVERR, policy RPOISON", idx, CPL_POISONED, ERR_RD_BUS);
    check_log_case("SLVERR, policy RPOISON", ERR_RD_BUS, SRC_DMA);
  endtask

  task part_spm_ue();
    int                      area = spm_region(4 * WBY);
    int                      idx;
    int                      k;
    ri_layer                 l;
    bit      [DESC_BITS-1:0] cmp;
    submit();
    wait_done();
    set_policy(1 << 2);
    // a DMA store reading the planted word
    plant(area + WBY, 73'h3);
    clear_first();
    idx = next_idx();
    void'(store_from(area, 3 * WBY));
    submit();
    wait_done();
    check_case("store, policy SPM_UE", idx, CPL_ABORTED, ERR_SPM_UE);
    check_log_case("store, policy SPM_UE", ERR_SPM_UE, SRC_SPM);
    // a convolution reading it in its first input word
    l = (WBY == 32) ? conv1x1(4, 4, 32, 16) : conv1x1(2, 4, 8, 8);
    layer_loaded(l, ri_gen_wmat::SP_RAND50, l, cmp);
    plant(l.in_base, 73'h3 << 20);
    clear_first();
    idx = next_idx();
    add(cmp);
    submit();
    wait_done();
    check_case("compute, policy SPM_UE", idx, CPL_ABORTED, ERR_SPM_UE);
    check_log_case("compute, policy SPM_UE", ERR_SPM_UE, SRC_SPM);
    // the model's first error: the planted word, from the window fill
    begin
      ri_exp_cpl_s e = env.model.exp_cpl[rec_k(idx)];
      if ({e.rec.err_addr_hi, e.rec.err_addr_lo} != 40'(l.in_base) ||
          int'(e.rec.err_info[19:16]) != SPM_P_WIN || e.rec.err_info[7:0] != 0)
        ri_log::error($sformatf("compute, policy SPM_UE: the model names %02h%08h info %08h",
                                e.rec.err_addr_hi, e.rec.err_addr_lo, e.rec.err_info));
    end
    // a clean store afterwards
    void'(store_from(area + 2 * WBY, 2 * WBY));
    submit();
    wait_done();
  endtask

  task part_acc_ue();
    ri_layer                 l;
    ri_layer                 l2;
    int                      idx;
    bit      [DESC_BITS-1:0] cmp;
    set_policy(1 << 3);
    l = (WBY == 32) ? conv1x1(4, 4, 4, 4) : conv1x1(2, 2, 4, 4);
    layer_loaded(l, ri_gen_wmat::SP_SINGLE, l, cmp);
    clear_first();
    arm(INJ_TGT_ACC, 73'h3 << 3);
    env.model.inject_acc(40'h3 << 3);
    idx = next_idx();
    add(cmp);
    submit();
    wait_done();
    check_applied("accumulator injection");
    check_case("compute, policy ACC_UE", idx, CPL_ABORTED, ERR_ACC_UE);
    check_log_case("compute, policy ACC_UE", ERR_ACC_UE, SRC_ACC);
    // the same layer without injection: exact against the model
    l2       = (WBY == 32) ? conv1x1(4, 4, 4, 4) : conv1x1(2, 2, 4, 4);
    spm_next = (spm_next + 4095) / 4096 * 4096;
    void'(queue_layer_x(l2, ri_gen_wmat::SP_SINGLE, 1));
    submit();
    wait_done();
  endtask

  virtual task body();
    case (part)
      "rpoison": part_rpoison();
      "spm_ue":  part_spm_ue();
      "acc_ue":  part_acc_ue();
      default:   ri_log::error({"unknown +PART=", part});
    endcase
  endtask
endclass
