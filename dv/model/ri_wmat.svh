// ri_wmat: a weight matrix of M rows (output channels) by K columns (reduction elements,
// convolution order k = tap*Cp + ci), INT8 (w) or BF16 bit patterns (w16, when bf16 is
// set). Rows and columns beyond M and K are zero. A BF16 element is stored in the image
// when its bit pattern is not +0 (so -0 and subnormal weights are stored). INT4 weights
// (is_int4) are values -8..7 in w (get / set); a non-zero one is stored, and a zero one
// only when marked with set_zero_stored() (a zero nibble is a legal stored value).
class ri_wmat;
  int        m;
  int        k;
  bit        bf16;
  bit        is_int4;
  byte       w[];
  bit [15:0] w16[];
  bit        z4[];  // INT4: zero value stored in the image

  function new(int m_rows, int k_cols, bit is_bf16 = 0, bit int4 = 0);
    m = m_rows;
    k = k_cols;
    bf16 = is_bf16 && !int4;
    is_int4 = int4;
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

  // element present in the image (non-zero bit pattern, or an INT4 zero marked stored)
  function bit nz(int r, int c);
    if (is_int4 && r >= 0 && c >= 0 && r < m && c < k && z4.size() != 0 && z4[r * k + c])
      return 1;
    return bf16 ? (get16(r, c) != 0) : (get(r, c) != 0);
  endfunction

  // INT4: element (r, c) holds zero and is stored in the image.
  function void set_zero_stored(int r, int c);
    if (z4.size() == 0) begin
      z4 = new[m * k];
      foreach (z4[i]) z4[i] = 0;
    end
    w[r * k + c] = 0;
    z4[r * k + c] = 1;
  endfunction

  function byte get(int r, int c);
    if (r < 0 || c < 0 || r >= m || c >= k) return 0;
    return w[r * k + c];
  endfunction

  function void set(int r, int c, byte v);
    if (is_int4 && (v < -8 || v > 7))
      ri_log::error($sformatf("ri_wmat: INT4 value %0d at %0d,%0d out of -8..7", v, r, c));
    w[r * k + c] = v;
    if (z4.size() != 0) z4[r * k + c] = 0;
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
    if (!bf16) foreach (w[i]) if (w[i] != 0 || (z4.size() != 0 && z4[i])) n++;
    return n;
  endfunction
endclass
