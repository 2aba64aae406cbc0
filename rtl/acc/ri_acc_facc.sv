// ri_acc_facc: FP32 accumulate adders of one accumulator entry. Every word
// {poison, data} of the entry gets fadd(old, quad sum) (ri_fp32_add, two stages) and
// poison = old poison OR sum poison, delayed with the sum.
// Latency: FACC_LAT = 2 cycles of i_en from the operands to o_new. No reset: a datapath
// block; the read-modify-write pipeline tracks which stage holds a group.
module ri_acc_facc
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG      = CFG_VISION,
    localparam int unsigned L        = CFG.NUM_LANES,
    localparam int unsigned R        = ACC_ROWS,
    localparam int unsigned PW       = ACC_DW + 1,
    localparam int unsigned FACC_LAT = 2
) (
    input  logic                        i_clk,
    input  logic                        i_en,   // advance the adder pipeline
    input  logic [R-1:0][L-1:0][PW-1:0] i_old,  // {poison, data} before the update
    input  logic [R-1:0][L-1:0][PW-1:0] i_sum,  // {poison, quad sum}
    output logic [R-1:0][L-1:0][PW-1:0] o_new   // {poison, fadd(old, sum)}
);

  logic [R-1:0][L-1:0] pois_r[FACC_LAT];

  for (genvar r = 0; r < R; r++) begin : g_row
    for (genvar p = 0; p < L; p++) begin : g_lane
      logic [ACC_DW-1:0] sum;

      ri_fp32_add #(
          .STAGES(FACC_LAT)
      ) u_add (
          .i_clk(i_clk),
          .i_en (i_en),
          .i_a  (i_old[r][p][ACC_DW-1:0]),
          .i_b  (i_sum[r][p][ACC_DW-1:0]),
          .o_sum(sum)
      );
      assign o_new[r][p] = {pois_r[FACC_LAT-1][r][p], sum};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int unsigned r = 0; r < R; r++) begin
        for (int unsigned p = 0; p < L; p++) begin
          pois_r[0][r][p] <= i_old[r][p][ACC_DW] | i_sum[r][p][ACC_DW];
        end
      end
      for (int unsigned k = 1; k < FACC_LAT; k++) begin
        pois_r[k] <= pois_r[k-1];
      end
    end
  end

  // ------------------------------------------------------------ parameter checks
  if (ACC_DW != 32) begin : g_bad_dw
    $error("ri_acc_facc: accumulator words are binary32");
  end

endmodule
