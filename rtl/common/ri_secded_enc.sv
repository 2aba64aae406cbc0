// ri_secded_enc: Hsiao SECDED encoder. Check bit j is the XOR of the data bits whose
// column (ri_secded_pkg::hsiao_col) has bit j set. CW = ri_secded_pkg::check_bits(DW):
// 8 for DW 65, 7 for DW 33.
// Latency: combinational. No handshake.
module ri_secded_enc
  import ri_secded_pkg::*;
#(
    parameter  int unsigned DW = 65,
    localparam int unsigned CW = check_bits(DW)
) (
    input  logic [DW-1:0] i_data,  // protected bits (data and poison)
    output logic [CW-1:0] o_check  // check bits
);

  for (genvar j = 0; j < CW; j++) begin : g_check
    localparam logic [MAX_DW-1:0] MASK = check_mask(DW, j);
    assign o_check[j] = ^(i_data & MASK[DW-1:0]);
  end

  // ------------------------------------------------------------ parameter checks
  if (DW < 1 || DW > MAX_DW) begin : g_dw_check
    $error("ri_secded_enc: DW must be 1..MAX_DW");
  end
  if (CW > MAX_CW) begin : g_cw_check
    $error("ri_secded_enc: check bits exceed MAX_CW");
  end

`ifndef SYNTHESIS
  // Every data column is odd weight >= 3 and distinct from its predecessor.
  initial begin
    for (int unsigned i = 0; i < DW; i++) begin
      assert ($countones(hsiao_col(DW, i)) >= 3 && $countones(hsiao_col(DW, i)) % 2 == 1)
      else $error("ri_secded_enc: column %0d is not odd weight >= 3", i);
      if (i > 0) begin
        assert (hsiao_col(DW, i) != hsiao_col(DW, i - 1))
        else $error("ri_secded_enc: columns %0d and %0d repeat", i - 1, i);
      end
    end
  end
`endif

endmodule
