// ri_secded_pkg: elaboration-time construction of the Hsiao SECDED codes used by
// ri_secded_enc and ri_secded_dec. check_bits(DW) gives the number of check bits for DW
// protected bits (8 for 65, 7 for 33). Data bit i uses column hsiao_col(DW, i): the r-bit
// values of weight 3, then weight 5, and so on, each weight in increasing numeric order,
// one per data bit starting at data bit 0. Check bit j uses the unit column 1 << j.
// No logic; every function is evaluated at elaboration only.
package ri_secded_pkg;

  localparam int unsigned MAX_DW = 256;  // largest supported protected width
  localparam int unsigned MAX_CW = 10;  // check bits for MAX_DW

  typedef logic [MAX_CW-1:0] col_t;

  // Smallest r with enough odd-weight (>= 3) columns: 2^(r-1) - r >= dw.
  function automatic int unsigned check_bits(input int unsigned dw);
    int unsigned r;
    r = 3;
    while (((1 << (r - 1)) - r) < dw) r++;
    return r;
  endfunction

  // Next larger value with the same number of set bits (v must be non-zero).
  function automatic int unsigned next_same_weight(input int unsigned v);
    int unsigned low;
    int unsigned ripple;
    low    = v & (~v + 1);
    ripple = v + low;
    return (((ripple ^ v) >> 2) / low) | ripple;
  endfunction

  // Column of data bit idx of the code protecting dw bits.
  function automatic col_t hsiao_col(input int unsigned dw, input int unsigned idx);
    int unsigned r;
    int unsigned w;
    int unsigned v;
    int unsigned n;
    r = check_bits(dw);
    n = 0;
    for (w = 3; w <= r; w += 2) begin
      v = (1 << w) - 1;
      while (v < (1 << r)) begin
        if (n == idx) return col_t'(v);
        n++;
        v = next_same_weight(v);
      end
    end
    return '0;
  endfunction

  // Data bits that check bit j covers: bit i set when column i has bit j set.
  function automatic logic [MAX_DW-1:0] check_mask(input int unsigned dw, input int unsigned j);
    logic        [MAX_DW-1:0] m;
    int unsigned              r;
    int unsigned              w;
    int unsigned              v;
    int unsigned              n;
    m = '0;
    r = check_bits(dw);
    n = 0;
    for (w = 3; w <= r; w += 2) begin
      v = (1 << w) - 1;
      while (v < (1 << r) && n < dw) begin
        m[n] = ((v >> j) & 1) != 0;
        n++;
        v = next_same_weight(v);
      end
    end
    return m;
  endfunction

endpackage
