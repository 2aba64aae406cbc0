// ri_wmat: a weight matrix of M rows (output channels) by K columns (reduction elements,
// convolution order k = tap*Cp + ci), INT8 (w) or BF16 bit patterns (w16, when bf16 is
// set). Rows and columns beyond M and K are zero. A BF16 element is stored in the image
// when its bit pattern is not +0 (so -0 and subnormal weights are stored).
class ri_wmat;
  int        m;
  int        k;
  bit        bf16;
  byte       w[];
  bit [15:0] w16[];

  function new(int m_rows, int k_cols, bit is_bf16 = 0);
    m = m_rows;
    k = k_cols;
    bf16 = is_bf16;
    w = new[m * k];
    foreach (w[i]) w[i] = 0;
    if (bf16) begin
      w16 = new[m * k];
      foreach (w16[i]) w16[i] = 0;
    end
  endfunction

  function bit [15:0] get16(int r, int c);
    if (r < 0 || c < 0 || r >= m || c >= k) return 0;
    return w16[r * k + c];
  endfunction

  function void set16(int r, int c, bit [15:0] v);
    w16[r * k + c] = v;
  endfunction

  // element present in the image (non-zero bit pattern)
  function bit nz(int r, int c);
    return bf16 ? (get16(r, c) != 0) : (get(r, c) != 0);
  endfunction

  function byte get(int r, int c);
    if (r < 0 || c < 0 || r >= m || c >= k) return 0;
    return w[r * k + c];
  endfunction

  function void set(int r, int c, byte v);
    w[r * k + c] = v;
  endfunction

  function int block_rows();
    return (m + 3) / 4;
  endfunction

  function int tile_cols();
    return (k + 3) / 4;
  endfunction

  function int nonzeros();
    int n = 0;
    if (bf16) foreach (w16[i]) if (w16[i] != 0) n++;
    if (!bf16) foreach (w[i]) if (w[i] != 0) n++;
    return n;
  endfunction
endclass
