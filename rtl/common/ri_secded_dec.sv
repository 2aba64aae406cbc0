// ri_secded_dec: Hsiao SECDED decoder and corrector for the code of ri_secded_enc.
// The syndrome is the recomputed check bits XOR the stored ones. Zero: no error. Equal
// to a data column: that data bit is flipped back (o_ce). A unit column: a check bit
// flipped, data is returned unchanged (o_ce). Any other value (even weight, or an odd
// weight that is no column): uncorrectable (o_ue), data returned as stored.
// Latency: combinational. The caller registers the SRAM output before this decoder.
module ri_secded_dec
  import ri_secded_pkg::*;
#(
    parameter  int unsigned DW = 65,
    localparam int unsigned CW = check_bits(DW)
) (
    input  logic [DW-1:0] i_data,      // stored protected bits
    input  logic [CW-1:0] i_check,     // stored check bits
    output logic [DW-1:0] o_data,      // corrected protected bits
    output logic [CW-1:0] o_syndrome,  // syndrome, for the error log
    output logic          o_ce,        // one bit corrected
    output logic          o_ue         // uncorrectable error
);

  logic [CW-1:0] check_calc;
  logic [DW-1:0] flip;
  logic          data_err;
  logic          check_err;

  ri_secded_enc #(
      .DW(DW)
  ) u_enc (
      .i_data (i_data),
      .o_check(check_calc)
  );

  assign o_syndrome = check_calc ^ i_check;

  // One comparator per data column; at most one can match.
  for (genvar i = 0; i < DW; i++) begin : g_flip
    localparam col_t COL = hsiao_col(DW, i);
    assign flip[i] = (o_syndrome == COL[CW-1:0]);
  end

  assign data_err  = |flip;
  // Exactly one syndrome bit set: a flipped check bit.
  assign check_err = (o_syndrome != '0) && ((o_syndrome & (o_syndrome - 1'b1)) == '0);
  assign o_data    = i_data ^ flip;
  assign o_ce      = data_err | check_err;
  assign o_ue      = (o_syndrome != '0) && !o_ce;

  // ------------------------------------------------------------ parameter checks
  if (DW < 1 || DW > MAX_DW) begin : g_dw_check
    $error("ri_secded_dec: DW must be 1..MAX_DW");
  end

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({i_data, i_check})) begin
      assert ($onehot0(flip))
      else $error("ri_secded_dec: several columns match");
      assert (!(o_ce && o_ue))
      else $error("ri_secded_dec: ce and ue together");
    end
  end
`endif

endmodule
