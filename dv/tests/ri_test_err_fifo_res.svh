// ri_test_err_fifo_res: a single-shot data-field parity injection into FIFO ID 17 (the
// post-processor's residual word buffers, errors chapter, Internal FIFO parity) armed
// while an INT8 residual layer runs. The layer is one post-processor job (one pixel
// group, one channel group; its parameter records fit the four-word response FIFO) with
// a deep reduction (3 x 3 kernel over many input channels); STARVE_LIMIT is 2. The shot is
// armed ARM_DELAY cycles after the command is seen executing; the residual buffers are
// written only when the job's residual words arrive, after its last K-slice, so the shot
// lands in the layer's residual words (checked: INJ_CTRL.ARM cleared) and the model is
// told so (inject_fifo before the doorbell). The model predicts from the errors chapter:
// FIFO_DATA is a data error; under the default policy the layer completes POISONED with
// class FIFO_DATA (source VPP), the error log holds that one report, and the residual
// element is poisoned. Which element is a cycle-level event (the residual word the shot
// lands in), so the model leaves the poison of the layer's outputs and the poison counts
// of the layer and of the store of its outputs open, with at least one output lane
// poisoned, which makes the store POISONED. Checked: the shot was applied, both records,
// the first-error capture, IRQ_STATUS, the stored output values exact (model), and at
// least one output lane stored with WPOISON.
class ri_test_err_fifo_res extends ri_test_err_base;
  localparam int ARM_DELAY = 400;  // core cycles from the command's dispatch to the arming

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    ri_layer l = new();
    bit [DESC_BITS-1:0] cmp;
    int idx;
    int npois;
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
    void'(store_from(l.out_base, out_n));
    env.model.inject_fifo(FID_VPP_RES, 0);
    submit();
    wait_exec(l.tag);
    repeat (ARM_DELAY) @(posedge env.axi_vif.clk);
    arm(INJ_TGT_FIFO, 73'(FID_VPP_RES));
    wait_done();
    check_applied("FIFO 17 during the residual layer");
    check_armed("FIFO 17 during the residual layer");
    check_model_rec("FIFO 17 data parity", idx);
    check_model_rec("store of the outputs", idx + 1);
    check_log("FIFO 17 data parity");
    check_irq_status("FIFO 17 data parity");
    // outputs: values exact, some lanes poisoned
    npois = pois_dc_check("stored outputs");
    if (npois == 0) ri_log::error("no output lane stored with WPOISON after the injection");
  endtask
endclass
