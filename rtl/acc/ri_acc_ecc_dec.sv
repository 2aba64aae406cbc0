// ri_acc_ecc_dec: SECDED decode of one accumulator entry (ACC_ROWS x NUM_LANES words of
// {check[6:0], poison, data[31:0]}) with an error summary: the number of corrected words,
// whether any word is uncorrectable, and the index (r * NUM_LANES + p) and syndrome of the
// lowest-numbered uncorrectable word. An uncorrectable word is returned with its poison
// bit set. i_en gates the summary per row (an invalid, unused or forwarded row reports
// nothing).
// Latency: combinational. The caller registers the SRAM output before this block.
module ri_acc_ecc_dec
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_VISION,
    localparam int unsigned L      = CFG.NUM_LANES,
    localparam int unsigned NW     = ACC_ROWS * CFG.NUM_LANES,
    localparam int unsigned CODE_W = ACC_DW + 1 + ACC_CHK,
    localparam int unsigned CNT_W  = $clog2(NW + 1)
) (
    input  logic [ACC_ROWS-1:0]                    i_en,      // report errors of these rows
    input  logic [ACC_ROWS-1:0][L-1:0][CODE_W-1:0] i_code,    // stored words
    output logic [ACC_ROWS-1:0][L-1:0][  ACC_DW:0] o_word,    // corrected {poison, data}
    output logic [   CNT_W-1:0]                    o_ce_cnt,  // corrected words
    output logic                                   o_ue,      // an uncorrectable word
    output logic [         7:0]                    o_ue_idx,  // lowest uncorrectable word
    output logic [ ACC_CHK-1:0]                    o_ue_syn   // its syndrome
);

  localparam int unsigned PW = ACC_DW + 1;  // protected bits: data and poison

  logic [NW-1:0]              ce;
  logic [NW-1:0]              ue;
  logic [NW-1:0][ACC_CHK-1:0] syn;
  logic [NW-1:0][     PW-1:0] corr;
  logic [NW-1:0]              en;

  for (genvar w = 0; w < NW; w++) begin : g_word
    ri_secded_dec #(
        .DW(PW)
    ) u_dec (
        .i_data    (i_code[w/L][w%L][PW-1:0]),
        .i_check   (i_code[w/L][w%L][CODE_W-1:PW]),
        .o_data    (corr[w]),
        .o_syndrome(syn[w]),
        .o_ce      (ce[w]),
        .o_ue      (ue[w])
    );
    assign en[w]            = i_en[w/L];
    // An uncorrectable word keeps its stored data and becomes poisoned.
    assign o_word[w/L][w%L] = {corr[w][PW-1] | ue[w], corr[w][PW-2:0]};
  end

  ri_popcount #(
      .WIDTH(NW)
  ) u_ce_cnt (
      .i_data (ce & en),
      .o_count(o_ce_cnt)
  );

  // Lowest-numbered uncorrectable word, for the error log.
  always_comb begin
    o_ue     = 1'b0;
    o_ue_idx = '0;
    o_ue_syn = '0;
    for (int w = NW - 1; w >= 0; w--) begin
      if (ue[w] && en[w]) begin
        o_ue     = 1'b1;
        o_ue_idx = 8'(w);
        o_ue_syn = syn[w];
      end
    end
  end

  // ------------------------------------------------------------ parameter checks
  if (NW > 256) begin : g_bad_nw
    $error("ri_acc_ecc_dec: word index does not fit 8 bits");
  end
  if (ri_secded_pkg::check_bits(PW) != ACC_CHK) begin : g_bad_chk
    $error("ri_acc_ecc_dec: ACC_CHK does not match the SECDED code of 33 bits");
  end

endmodule
