// ri_test_desc_err: descriptor checks and per-command recovery. Between good commands the
// ring holds an unknown opcode, a compute command asking for band streaming (ext_io,
// not built) and a
// DMA command whose scratchpad extent overflows; each must complete with status ABORTED
// and error class DESC while the queue continues (stop-on-error off) and the good
// commands around them complete exactly as the model predicts.
class ri_test_desc_err extends ri_test_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    ri_gen_layer g = new();
    ri_layer l;
    ri_layer bad;
    ri_dma_op op = new();
    bit [DESC_BITS-1:0] d;
    if (CFG.NUM_LANES < 16) begin
      g.max_hw = 5;
      g.max_c = 12;
      g.max_m = 8;
    end
    void'(g.draw(l));
    l = queue_layer(l, ri_gen_wmat::SP_RAND50);
    // unknown opcode
    d = '0;
    d[7:0] = 8'h07;
    d[31:16] = 16'(tag_next++);
    add(d);
    // compute with input and output in external memory (band streaming is not built)
    bad = new();
    bad.from_bits(l.to_bits());
    bad.ext_io = 1;
    bad.tag = tag_next++;
    add(bad.to_bits());
    // DMA whose scratchpad extent passes the end of the scratchpad
    op.dir = 0;
    op.ext_addr = ext_alloc(4096);
    op.spm_addr = CFG.SPM_BYTES - 64;
    op.row_bytes = 128;
    add_dma(op);
    // a good store after the errors
    store_blob(l.out_base, l.out_h * l.out_row_pitch);
    submit();
    wait_done();
  endtask
endclass
