// ri_test_err_desc: DMA descriptor checks at their boundary, and the detail they report.
// A 3-D load and a 3-D store whose scratchpad extent (data-formats chapter, Descriptor
// checks: spm_addr + (planes-1)*spm_plane_stride + (rows-1)*spm_row_stride + row_bytes)
// ends exactly at the end of the scratchpad must execute (the model predicts the stored
// bytes); the same load one row further must be rejected. Each rejected descriptor
// (extent one row past the end, row_bytes 0, rows 0, planes 0, an unknown opcode) must
// complete ABORTED with class DESC and err_info = {16'b0, word, code} as the
// command-processor chapter's table of checks gives them; the queue continues.
class ri_test_err_desc extends ri_test_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  // A 3-D DMA of 2 planes x 2 rows x 64 bytes whose scratchpad extent is 704 bytes.
  function ri_dma_op op3d(bit dir, int spm_addr);
    ri_dma_op op = new();
    op.dir = dir;
    op.ext_addr = ext_alloc(4096);
    op.spm_addr = spm_addr;
    op.row_bytes = 64;
    op.rows = 2;
    op.planes = 2;
    op.ext_row_stride = 256;
    op.ext_plane_stride = 1024;
    op.spm_row_stride = 128;
    op.spm_plane_stride = 512;
    return op;
  endfunction

  virtual task body();
    localparam int EXT = 512 + 128 + 64;
    int top = CFG.SPM_BYTES - EXT;
    int idx[$];
    bit [15:0] info[$];
    string what[$];
    ri_dma_op op;
    bit [DESC_BITS-1:0] d;
    byte unsigned b[];
    // the load source, and the exact fit: load, then store the same rows back
    op = op3d(0, top);
    b = new[4096];
    foreach (b[i]) b[i] = 8'($urandom);
    env.put_ext(op.ext_addr, b);
    add_dma(op);
    add_dma(op3d(1, top));
    // one row past the end: extent above the scratchpad size (word 4, code 0x13)
    idx.push_back(next_idx());
    info.push_back({8'd4, 8'h13});
    what.push_back("extent one row past the scratchpad");
    op = op3d(0, top + 128);
    env.put_ext(op.ext_addr, b);
    add_dma(op);
    // row_bytes 0 (word 5, 0x10), rows 0 (word 5, 0x11), planes 0 (word 6, 0x12)
    idx.push_back(next_idx());
    info.push_back({8'd5, 8'h10});
    what.push_back("row_bytes 0");
    op = op3d(1, 0);
    op.row_bytes = 0;
    add_dma(op);
    idx.push_back(next_idx());
    info.push_back({8'd5, 8'h11});
    what.push_back("rows 0");
    op = op3d(1, 0);
    op.rows = 0;
    add_dma(op);
    idx.push_back(next_idx());
    info.push_back({8'd6, 8'h12});
    what.push_back("planes 0");
    op = op3d(1, 0);
    op.planes = 0;
    add_dma(op);
    // unknown opcode (word 0, 0x01)
    idx.push_back(next_idx());
    info.push_back({8'd0, 8'h01});
    what.push_back("unknown opcode");
    d = '0;
    d[7:0] = 8'h07;
    d[31:16] = 16'(tag_next++);
    add(d);
    // a good store after the errors
    add_dma(op3d(1, top));
    submit();
    wait_done();
    foreach (idx[i])
      check_case(what[i], idx[i], CPL_ABORTED, ERR_DESC);
  endtask
endclass
