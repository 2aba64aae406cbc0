// ri_test_desc_err: descriptor checks and per-command recovery. Between good commands the
// ring holds an unknown opcode, a pool command asking for band streaming (ext_io, which
// only a compute command may use: check code 0x03) and a DMA command whose scratchpad
// extent overflows; each must complete with status ABORTED, error class DESC, err_addr
// the descriptor address and err_info {descriptor word, check code} of the command
// processor chapter (0x0001, 0x0103, 0x0413) while the queue continues (stop-on-error
// off) and the good commands around them complete exactly as the model predicts. The
// model predicts the rejections too; the test checks that its prediction is the
// chapter's.
class ri_test_desc_err extends ri_test_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    ri_gen_layer g = new();
    ri_layer l;
    ri_layer p = new();
    ri_dma_op op = new();
    bit [DESC_BITS-1:0] d;
    int idx0;
    bit [31:0] info[3] = '{32'h0001, 32'h0103, 32'h0413};
    if (CFG.NUM_LANES < 16) begin
      g.max_hw = 5;
      g.max_c = 12;
      g.max_m = 8;
    end
    void'(g.draw(l));
    l = queue_layer(l, ri_gen_wmat::SP_RAND50);
    idx0 = next_idx();
    // unknown opcode
    d = '0;
    d[7:0] = 8'h07;
    d[31:16] = 16'(tag_next++);
    add(d);
    // a valid 2x2 max pool of the layer's input region, but with ext_io
    p.opcode = OP_POOL;
    p.mode = POOL_MAX;
    p.kh = 2;
    p.kw = 2;
    p.stride = 2;
    p.in_h = 2;
    p.in_w = 2;
    p.in_c = 4;
    p.out_h = 1;
    p.out_w = 1;
    p.out_c = 4;
    p.in_pix_pitch = 4;
    p.in_row_pitch = 8;
    p.out_pix_pitch = 4;
    p.out_row_pitch = 4;
    p.in_base = l.in_base;
    p.out_base = l.out_base;
    p.param_base = l.param_base;
    p.ext_io = 1;
    p.tag = tag_next++;
    add(p.to_bits());
    // DMA whose scratchpad extent passes the end of the scratchpad
    op.dir = 0;
    op.ext_addr = ext_alloc(4096);
    op.spm_addr = CFG.SPM_BYTES - 64;
    op.row_bytes = 128;
    add_dma(op);
    // a good store after the errors
    store_blob(l.out_base, l.out_h * l.out_row_pitch);
    submit();
    // the model predicts the records (compared by the scoreboard); they must be the
    // chapter's
    for (int i = 0; i < 3; i++) begin
      ri_exp_cpl_s e = env.model.exp_cpl[rec_k(idx0 + i)];
      if (e.rec.status != CPL_ABORTED || e.rec.err_class != ERR_DESC || !e.check_detail ||
          e.rec.err_info != info[i] || {e.rec.err_addr_hi, e.rec.err_addr_lo} !=
          40'(ring_base + 64 * ((idx0 + i) & ((1 << ring_log2) - 1))))
        ri_log::error($sformatf("model predicts status %0d class %0d info %08h, not %08h",
                                e.rec.status, e.rec.err_class, e.rec.err_info, info[i]));
    end
    wait_done();
    for (int i = 0; i < 3; i++)
      check_case("rejected descriptor", idx0 + i, CPL_ABORTED, ERR_DESC);
  endtask
endclass
