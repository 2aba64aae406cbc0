// ri_test_err_rpoison: RPOISON through the array to the output tile. A small 1x1
// convolution whose activation load meets RPOISON on two 64-bit lanes and whose weight
// load meets RPOISON on one lane of the value array (never on pointers, headers or
// column indices, which would be a format error); sub-word 1 of the parameter load's
// first beat is poisoned too (every output of the channels whose record lies in it is
// poisoned). Under the default policy the loads complete POISONED (class
// RPOISON), the compute completes POISONED with the poisoned-lane count of its outputs,
// and the store carries WPOISON on exactly the lanes the model predicts. The first-error
// capture holds the first RPOISON (source DMA, address of the beat).
class ri_test_err_rpoison extends ri_test_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    ri_layer l;
    int br;
    int voff;
    longint pa;
    longint first_beat;
    if (WBY == 32) l = conv1x1(4, 4, 64, 16);
    else l = conv1x1(3, 3, 16, 8);
    l = queue_layer_x(l, ri_gen_wmat::SP_RAND50);
    br = l.br();
    voff = ri_bbcsr::val_off(br, l.wt_tiles);
    // activation lanes: pixel 1 channels 0..7 and pixel 3 channels 8..15
    env.errs.add_rd(act_ext + l.in_pix_pitch, act_ext + l.in_pix_pitch + 7, AXI_RESP_OKAY, 1);
    env.errs.add_rd(act_ext + 3 * l.in_pix_pitch + 8, act_ext + 3 * l.in_pix_pitch + 15,
                    AXI_RESP_OKAY, 1);
    // one lane of the value array (whole lane inside the values)
    if (l.wt_val_bytes >= 24) begin
      longint va = (wt_ext + voff + 8 + 7) & ~longint'(7);
      env.errs.add_rd(va, va + 7, AXI_RESP_OKAY, 1);
    end
    // parameters: sub-word 1 of the first beat of the parameter load
    pa = last_param_ext(l);
    env.errs.add_rd(pa + 8, pa + 15, AXI_RESP_OKAY, 1);
    first_beat = (act_ext + l.in_pix_pitch) & ~longint'(WBY - 1);
    clear_first();
    submit();
    wait_done();
    check_log_case("RPOISON", ERR_RPOISON, SRC_DMA);
    begin
      int k = env.model.exp_cpl.size();
      // loads: act, weights, params, output init, guard; then compute, store
      check_case("activation load", int'(env.model.exp_cpl[k-7].rec.desc_index), CPL_POISONED,
                 ERR_RPOISON);
      check_case("compute", int'(env.model.exp_cpl[k-2].rec.desc_index), CPL_POISONED, ERR_NONE);
      if (env.model.exp_cpl[k-2].rec.poison_count == 0)
        ri_log::error("model: compute record without poisoned lanes; test is not effective");
    end
    check_irq_status("RPOISON");
  endtask

  // External address of the parameter load: third DMA load of the layer.
  function longint last_param_ext(ri_layer l);
    ri_dma_op op = new();
    op.from_bits(pending[2]);
    return op.ext_addr;
  endfunction
endclass
