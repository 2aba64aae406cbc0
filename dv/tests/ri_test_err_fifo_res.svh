// ri_test_err_fifo_res: a single-shot data-field parity injection into FIFO ID 17 (the
// post-processor's residual word buffers, errors chapter, Internal FIFO parity) armed
// while an INT8 residual layer runs. The layer is one post-processor job (one pixel
// group, one channel group; its parameter records fit the four-word response FIFO) with
// a deep reduction (3 x 3 kernel over many input channels); STARVE_LIMIT is 2. The shot is
// armed ARM_DELAY cycles after the command is seen executing; the residual buffers are
// written only when the job's residual words arrive, after its last K-slice. The errors
// chapter: FIFO_DATA is a data error; under the default policy the layer completes
// POISONED with class FIFO_DATA (source VPP) and the residual element is poisoned (that
// output element). Checked: the shot was applied (INJ_CTRL.ARM cleared), the record, the
// first-error capture, the stored output values exact (model), and at least one output
// lane stored with WPOISON.
class ri_test_err_fifo_res extends ri_test_err_base;
  localparam int ARM_DELAY = 400;  // core cycles from the command's dispatch to the arming

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    ri_layer l = new();
    bit [DESC_BITS-1:0] cmp;
    int idx;
    int k;
    int npois = 0;
    int nbad = 0;
    longint ea;
    int out_n;
    l.mode = MODE_CONV;
    l.dtype = DT_INT8;
    l.out_fmt = 0;
    l.act = ACT_NONE;
    l.residual_en = 1;
    l.kh = 3;
    l.kw = 3;
    l.pad_top = 1;
    l.pad_left = 1;
    l.in_h = (WBY == 32) ? 4 : 2;
    l.in_w = l.in_h;
    l.in_c = (WBY == 32) ? 128 : 256;
    l.out_h = l.in_h;
    l.out_w = l.in_w;
    // every parameter record of the job fits the 4-word response FIFO at once
    l.out_c = (WBY == 32) ? 8 : 2;
    l.in_pix_pitch = l.cp();
    l.in_row_pitch = l.cp() * l.in_w;
    l.out_pix_pitch = l.out_c;
    l.out_row_pitch = l.out_c * l.out_w;
    out_n = l.out_h * l.out_row_pitch;
    env.apb.wr(REG_STARVE_LIMIT, 2);
    l = queue_feat(l, ri_gen_wmat::SP_DENSE, 0, ri_gen_params::PWL_SIGMOID, 0);
    cmp = pending.pop_back();
    void'(pending_irq.pop_back());
    submit();
    wait_done();
    clear_first();
    idx = next_idx();
    add(cmp);
    ea = store_from(l.out_base, out_n);
    submit();
    k = rec_k(idx);
    set_rec(k, CPL_POISONED, ERR_FIFO_DATA);
    env.sb.pc_loose[env.model.exp_cpl[k].cmd] = 1;
    begin
      int ks = rec_k(idx + 1);
      set_rec(ks, CPL_POISONED, ERR_NONE);
      env.sb.pc_loose[env.model.exp_cpl[ks].cmd] = 1;
    end
    for (int i = 0; i < out_n; i++) env.model.exp_dontcare[ea+i] = 1;
    wait_exec(l.tag);
    repeat (ARM_DELAY) @(posedge env.axi_vif.clk);
    arm(INJ_TGT_FIFO, 73'(FID_VPP_RES));
    wait_done();
    check_applied("FIFO 17 during the residual layer");
    check_rec("FIFO 17 data parity", idx, CPL_POISONED, ERR_FIFO_DATA);
    check_first("FIFO 17 data parity", ERR_FIFO_DATA, SRC_VPP);
    // outputs: values exact, some lanes poisoned
    foreach (env.mon.wr_log[i]) begin
      ri_axi_wr_txn t = env.mon.wr_log[i];
      foreach (t.bytes[a]) begin
        if (a < ea || a >= ea + out_n) continue;
        if (t.bytes[a] != env.model.exp_wr[a]) nbad++;
        if (t.pois[a]) npois++;
      end
    end
    ri_log::info($sformatf("stored outputs: %0d bytes poisoned, %0d wrong", npois, nbad));
    if (nbad != 0) ri_log::error($sformatf("%0d stored output bytes differ from the model", nbad));
    if (npois == 0) ri_log::error("no output lane stored with WPOISON after the injection");
  endtask
endclass
