// ri_wmat: an INT8 weight matrix of M rows (output channels) by K columns (reduction
// elements, convolution order k = tap*Cp + ci). Rows and columns beyond M and K are zero.
class ri_wmat;
  int  m;
  int  k;
  byte w[];

  function new(int m_rows, int k_cols);
    m = m_rows;
    k = k_cols;
    w = new[m * k];
    foreach (w[i]) w[i] = 0;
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
    foreach (w[i]) if (w[i] != 0) n++;
    return n;
  endfunction
endclass
