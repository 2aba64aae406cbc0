// ri_dma_op: a DMA command (opcode 0x01) as a transaction, with its 64-byte descriptor
// encoding (formats chapter, descriptors) and the descriptor checks.
class ri_dma_op;
  bit      irq_en;
  bit      wait_prev = 1;  // word 0 bit 9: a DMA command always waits; set as for compute
  int      tag;
  bit      dir;          // 0 load, 1 store
  longint  ext_addr;
  int      spm_addr;
  int      row_bytes = 1;
  int      rows = 1;
  int      planes = 1;
  longint  ext_row_stride;
  longint  ext_plane_stride;
  int      spm_row_stride;
  int      spm_plane_stride;

  function bit [DESC_BITS-1:0] to_bits();
    dma_desc_t d;
    d = '0;
    d.w0.opcode = OP_DMA;
    d.w0.irq_en = irq_en;
    d.w0.wait_prev = wait_prev;
    d.w0.tag = 16'(tag);
    d.dir = dir;
    d.ext_addr_lo = ext_addr[31:0];
    d.ext_addr_hi = ext_addr[39:32];
    d.spm_addr = 20'(spm_addr);
    d.row_bytes = 16'(row_bytes);
    d.rows = 16'(rows);
    d.planes = 16'(planes);
    d.ext_row_stride = ext_row_stride[31:0];
    d.ext_plane_stride = ext_plane_stride[31:0];
    d.spm_row_stride = 20'(spm_row_stride);
    d.spm_plane_stride = 20'(spm_plane_stride);
    return d;
  endfunction

  function void from_bits(bit [DESC_BITS-1:0] b);
    dma_desc_t d;
    d = b;
    irq_en = d.w0.irq_en;
    wait_prev = d.w0.wait_prev;
    tag = d.w0.tag;
    dir = d.dir;
    ext_addr = {d.ext_addr_hi, d.ext_addr_lo};
    spm_addr = d.spm_addr;
    row_bytes = d.row_bytes;
    rows = d.rows;
    planes = d.planes;
    ext_row_stride = d.ext_row_stride;
    ext_plane_stride = d.ext_plane_stride;
    spm_row_stride = d.spm_row_stride;
    spm_plane_stride = d.spm_plane_stride;
  endfunction

  // Descriptor checks of the formats chapter in the command processor chapter's order:
  // chk_code and chk_word (the word of the failing field) name the first that fails.
  int      chk_code;
  int      chk_word;
  function bit check(bit [DESC_BITS-1:0] b, int spm_bytes);
    dma_desc_t d;
    dma_desc_t m;
    longint ext;
    d = b;
    m = '0;
    m.w0.rsvd = '1;
    m.rsvd1 = '1;
    m.rsvd3 = '1;
    m.rsvd4 = '1;
    m.rsvd6 = '1;
    m.rsvd9 = '1;
    m.rsvd10 = '1;
    m.rsvd15_11 = '1;
    chk_code = 0;
    chk_word = 0;
    for (int w = 0; w < DESC_BITS / 32; w++)
      if ((b[32*w +: 32] & m[32*w +: 32]) != 0) return fail(DCHK_RSVD, w);
    if (row_bytes < 1) return fail(DCHK_DMA_ROW_BYTES, 5);
    if (rows < 1) return fail(DCHK_DMA_ROWS, 5);
    if (planes < 1) return fail(DCHK_DMA_PLANES, 6);
    ext = longint'(spm_addr) + longint'(planes - 1) * spm_plane_stride +
          longint'(rows - 1) * spm_row_stride + row_bytes;
    if (ext > spm_bytes) return fail(DCHK_DMA_EXTENT, 4);
    return 1;
  endfunction

  function bit fail(int code, int word);
    chk_code = code;
    chk_word = word;
    return 0;
  endfunction

  function string sprint();
    return $sformatf("dma %s ext=%010h spm=%05h %0dx%0dx%0d ers=%0d eps=%0d srs=%0d sps=%0d",
                     dir ? "store" : "load", ext_addr, spm_addr, row_bytes, rows, planes,
                     ext_row_stride, ext_plane_stride, spm_row_stride, spm_plane_stride);
  endfunction
endclass
