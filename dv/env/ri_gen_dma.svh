// ri_gen_dma: constrained-random 3-D DMA shapes with random alignment on both sides.
// Strides are never smaller than the extent they step over, so no byte is written twice
// by one command (the order of such writes is not specified).
class ri_gen_dma;
  rand int row_bytes;
  rand int rows;
  rand int planes;
  rand int ext_off;     // start offset within a 4 KiB page
  rand int spm_off;
  rand int ext_gap;     // ext_row_stride - row_bytes
  rand int spm_gap;
  rand int ext_pgap;    // ext_plane_stride - rows*ext_row_stride
  rand int spm_pgap;
  int max_row = 300;
  int max_rows = 6;
  int max_planes = 3;

  constraint c_sz {
    row_bytes inside {[1:max_row]};
    rows inside {[1:max_rows]};
    planes inside {[1:max_planes]};
    ext_off inside {[0:4095]};
    spm_off inside {[0:63]};
    ext_gap inside {[0:100]};
    spm_gap inside {[0:100]};
    ext_pgap inside {[0:200]};
    spm_pgap inside {[0:200]};
  }

  function int spm_extent();
    int rs = row_bytes + spm_gap;
    int ps = rows * rs + spm_pgap;
    return (planes - 1) * ps + (rows - 1) * rs + row_bytes;
  endfunction

  // Fills op with this shape between ext_base + ext_off and spm_base + spm_off.
  function void apply(ri_dma_op op, longint ext_base, int spm_base, bit dir);
    op.dir = dir;
    op.row_bytes = row_bytes;
    op.rows = rows;
    op.planes = planes;
    op.ext_row_stride = row_bytes + ext_gap;
    op.ext_plane_stride = rows * (row_bytes + ext_gap) + ext_pgap;
    op.spm_row_stride = row_bytes + spm_gap;
    op.spm_plane_stride = rows * (row_bytes + spm_gap) + spm_pgap;
    op.ext_addr = ext_base + ext_off;
    op.spm_addr = spm_base + spm_off;
  endfunction
endclass
