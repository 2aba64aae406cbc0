// ri_test_feat_poison: poison in each input of the feature paths reaches exactly the
// output sub-words the reference model predicts (the scoreboard compares WPOISON of every
// stored lane and the records' poison counts). RPOISON on one 64-bit lane of the
// external copy of: the input tensor of a BF16 convolution (accumulator path), the
// residual tensor of an INT8-output layer, the input of an average pool, and one entry
// of an activation table. +DTYPE=int8|bf16 sets the operand type of the convolution and
// the pool. The test checks that each compute record is POISONED with a poison count
// above zero, and, except for the table, that the model's poisoned output lanes are not
// all output lanes. For tracing, it prints the model's poisoned output elements by lane
// and every post-processor write that carries a poisoned sub-word (hierarchical
// reference to the post-processor's scratchpad write port). The record's poison_count
// counts the poisoned sub-words of every accepted post-processor write (post-processor
// chapter, write port; command processor chapter, statistics): a 64-bit lane that holds
// the last elements of one pixel and the first of the next is written twice, once per
// pixel, and counts once per write in which it is poisoned.
class ri_test_feat_poison extends ri_test_feat_layer;
  bit wr_probing;
  int wr_pois_lanes;  // poisoned sub-words of the post-processor's accepted writes

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  // Prints every post-processor write with a poisoned sub-word (hierarchical reference
  // into the DUT: the scratchpad request port of the post-processor's writes).
  task wr_probe();
    while (wr_probing) begin
      @(posedge env.axi_vif.clk);
      if (ri_tb_top.u_dut.spm_req_valid[SPM_P_VPP_WR] === 1'b1 &&
          ri_tb_top.u_dut.spm_req_ready[SPM_P_VPP_WR] === 1'b1 &&
          ri_tb_top.u_dut.spm_req_wpoison[SPM_P_VPP_WR] != 0) begin
        int n = $countones(ri_tb_top.u_dut.spm_req_wpoison[SPM_P_VPP_WR]);
        wr_pois_lanes += n;
        ri_log::info($sformatf("post-processor write: word %05h strobes %h poison %b",
                               ri_tb_top.u_dut.spm_req_addr[SPM_P_VPP_WR],
                               ri_tb_top.u_dut.spm_req_wstrb[SPM_P_VPP_WR],
                               ri_tb_top.u_dut.spm_req_wpoison[SPM_P_VPP_WR]));
      end
    end
  endtask

  // The model's poisoned output elements (scratchpad byte addresses), by lane.
  function void print_model_lanes(ri_layer l);
    string lanes[longint];
    for (int p = 0; p < l.pixels(); p++)
      for (int m = 0; m < l.out_c; m++) begin
        longint a = l.out_base + (p / l.out_w) * l.out_row_pitch + (p % l.out_w) *
                    l.out_pix_pitch + m * l.eout();
        if (env.model.spm_pois[a])
          lanes[a >> 3] = {lanes.exists(a >> 3) ? lanes[a >> 3] : "",
                           $sformatf(" p%0d.c%0d@%05h", p, m, a)};
      end
    foreach (lanes[x])
      ri_log::info($sformatf("model: poisoned lane %05h:%s", x << 3, lanes[x]));
  endfunction

  function int out_lanes(ri_layer l);
    bit lanes[longint];
    for (int p = 0; p < l.pixels(); p++)
      for (int m = 0; m < l.out_c * l.eout(); m++)
        lanes[(l.out_base + (p / l.out_w) * l.out_row_pitch + (p % l.out_w) * l.out_pix_pitch +
               m) >> 3] = 1;
    return lanes.num();
  endfunction

  // Output lanes holding a poisoned output element in the model's scratchpad.
  function int pois_lanes(ri_layer l);
    bit lanes[longint];
    for (int p = 0; p < l.pixels(); p++)
      for (int m = 0; m < l.out_c * l.eout(); m++) begin
        longint a = l.out_base + (p / l.out_w) * l.out_row_pitch + (p % l.out_w) *
                    l.out_pix_pitch + m;
        if (env.model.spm_pois[a]) lanes[a >> 3] = 1;
      end
    return lanes.num();
  endfunction

  task check_record(ri_layer l, string what, bit all_ok, int npl);
    bit found = 0;
    foreach (env.model.exp_cpl[i]) begin
      cpl_rec_t r = env.model.exp_cpl[i].rec;
      if (r.tag != 16'(l.tag) || r.status == CPL_ABORTED) continue;
      found = 1;
      if (r.status != CPL_POISONED || r.poison_count == 0 || npl == 0)
        ri_log::error($sformatf("poison %s: the model expects no poisoned output", what));
      else if (!all_ok && npl >= out_lanes(l))
        ri_log::error($sformatf("poison %s: every output lane poisoned (%0d)", what, npl));
      else
        ri_log::info($sformatf("poison %s: %0d of %0d output lanes poisoned, poison_count %0d",
                               what, npl, out_lanes(l), r.poison_count));
    end
    if (!found) ri_log::error($sformatf("poison %s: no record of the command", what));
  endtask

  // Poisons the external lane holding byte off of the blob at ext.
  function void poison_lane(longint ext, int off);
    longint a = (ext + off) & ~longint'(7);
    env.errs.add_rd(a, a + 7, AXI_RESP_OKAY, 1);
    ri_log::info($sformatf("RPOISON on external lane %010h", a));
  endfunction

  task phase(string what);
    ri_layer l;
    int      npl;
    int      dt = g.dtype;
    spm_next = 0;
    env.errs.clear();
    g.residual = 0;
    g.out_fmt = dt;
    g.fix_act = ACT_NONE;
    g.fix_mode = MODE_CONV;
    // stride 1, dilation 1: every input pixel is read by some output
    g.fix_stride = 1;
    g.fix_dil = 1;
    case (what)
      "acc": begin
        draw(l);
        l = queue_feat(l, ri_gen_wmat::SP_RAND50);
        poison_lane(feat_in_ext, $urandom_range(l.in_h - 1) * l.in_row_pitch +
                    $urandom_range(l.in_w - 1) * l.in_pix_pitch);
      end
      "res": begin
        g.residual = 1;
        g.out_fmt = 0;
        draw(l);
        l = queue_feat(l, ri_gen_wmat::SP_RAND50);
        poison_lane(feat_res_ext, $urandom_range(l.out_h - 1) * l.out_row_pitch +
                    $urandom_range(l.out_w - 1) * l.out_pix_pitch);
      end
      "pool": begin
        do l = g.make_pool(POOL_AVG, 3, 2, 1, dt); while (l.pixels() * l.out_c < min_outputs);
        l = queue_feat(l, ri_gen_wmat::SP_DENSE);
        poison_lane(feat_in_ext, $urandom_range(l.in_h - 1) * l.in_row_pitch +
                    $urandom_range(l.in_w - 1) * l.in_pix_pitch);
      end
      default: begin
        g.fix_act = ACT_PWL;
        draw(l);
        l = queue_feat(l, ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_TANH);
        poison_lane(feat_tbl_ext, 8 * $urandom_range(63));
      end
    endcase
    wr_pois_lanes = 0;
    submit();
    npl = pois_lanes(l);
    print_model_lanes(l);
    sample_feat(l, -1, ri_gen_params::PWL_TANH);
    wait_done();
    ri_log::info($sformatf("poison %s: post-processor writes carried %0d poisoned sub-words",
                           what, wr_pois_lanes));
    check_record(l, what, what == "table", npl);
    env.errs.clear();
  endtask

  virtual task body();
    read_args();
    g.max_hw = 6;
    g.max_c = (CFG.NUM_LANES < 16) ? 12 : 24;
    g.max_m = (CFG.NUM_LANES < 16) ? 8 : 16;
    min_outputs = 64;
    wr_probing = 1;
    fork
      wr_probe();
    join_none
    phase("acc");
    phase("res");
    phase("pool");
    phase("table");
    wr_probing = 0;
  endtask
endclass
