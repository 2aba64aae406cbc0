// ri_tb_acc_hsiao: SECDED columns of the 40-bit accumulator word, built from the rule of
// the numerics chapter (SECDED codes) and the common-cells chapter: the 7-bit values of
// weight 3 in increasing numeric order, one per data bit (data 0..31, then poison as bit
// 32), and unit columns for the check bits (codeword bits 33..39). The syndrome of a set of
// flipped codeword bits is the XOR of their columns; the testbench never encodes data, it
// only predicts what the decoder must report for an injected flip pattern.
class ri_tb_acc_hsiao;
  logic [ACC_CHK-1:0] col[CW];

  function new();
    int unsigned n;
    n = 0;
    for (int unsigned v = 1; v < (1 << ACC_CHK) && n < ACC_DW + 1; v++) begin
      if ($countones(v) == 3) begin
        col[n] = ACC_CHK'(v);
        n++;
      end
    end
    for (int unsigned j = 0; j < ACC_CHK; j++) col[ACC_DW + 1 + j] = ACC_CHK'(1 << j);
  endfunction

  function logic [ACC_CHK-1:0] syndrome(input logic [CW-1:0] flips);
    logic [ACC_CHK-1:0] s;
    s = '0;
    for (int unsigned i = 0; i < CW; i++) if (flips[i]) s ^= col[i];
    return s;
  endfunction
endclass
