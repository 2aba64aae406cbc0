// ri_acc_facc: FP32 accumulate adders of one accumulator entry. A BF16 or FP8 group
// updates at most one row per quad. Vision-inference (up to four FP8 quads of different
// rows, two BF16 quads): NA = 4 adders per lane, adder r on row r. Sensor-hub (one quad per
// group): NA = 1 adder per lane on the single row of i_rmask. Each gives {poison,
// fadd(old, quad sum)} (ri_fp32_add, two stages), poison = old poison OR sum poison, and
// its result is placed back in its row.
// Rows outside the mask carry no meaning on o_new (they are not written).
// Latency: FACC_LAT = 2 cycles of i_en from the operands to o_new. No reset: a datapath
// block; the read-modify-write pipeline tracks which stage holds a group. The adders run
// on a clock gated by i_en (ri_clk_gate) and keep i_en as their register enable.
module ri_acc_facc
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG      = CFG_VISION,
    localparam int unsigned L        = CFG.NUM_LANES,
    localparam int unsigned R        = ACC_ROWS,
    localparam int unsigned PW       = ACC_DW + 1,
    localparam int unsigned FACC_LAT = 2,
    localparam int unsigned NA       = (CFG.NUM_SLOTS / 4 == 1) ? 1 : ACC_ROWS
) (
    input  logic                        i_clk,
    input  logic                        i_test_en,  // clock-gate test enable
    input  logic                        i_en,       // advance the adder pipeline
    input  logic [R-1:0]                i_rmask,    // rows the group updates (NA = 1: one)
    input  logic [R-1:0][L-1:0][PW-1:0] i_old,      // {poison, data} before the update
    input  logic [R-1:0][L-1:0][PW-1:0] i_sum,      // {poison, quad sum}
    output logic [R-1:0][L-1:0][PW-1:0] o_new       // {poison, fadd(old, sum)}
);

  // The adder registers load only while a group is in the adder: clock-gated.
  logic add_gclk;
  ri_clk_gate u_cg_add (
      .i_clk    (i_clk),
      .i_en     (i_en),
      .i_test_en(i_test_en),
      .o_gclk   (add_gclk)
  );

  // ------------------------------------------------------------ row of each adder
  logic [NA-1:0][1:0] sel;  // at the operands
  logic [NA-1:0][1:0] sel_r                   [FACC_LAT];  // delayed with the sums

  always_comb begin
    sel = '0;
    if (NA == R) begin
      for (int unsigned k = 0; k < NA; k++) begin
        sel[k] = 2'(k);  // one adder per row
      end
    end else begin
      for (int r = R - 1; r >= 0; r--) begin
        if (i_rmask[r]) begin
          sel[0] = 2'(r);  // the (lowest) set row
        end
      end
    end
  end

  // ------------------------------------------------------------ adders
  logic [NA-1:0][L-1:0][ACC_DW-1:0] sum;
  logic [NA-1:0][L-1:0]             pois_in;
  logic [NA-1:0][L-1:0]             pois_r  [FACC_LAT];

  for (genvar k = 0; k < NA; k++) begin : g_add
    for (genvar p = 0; p < L; p++) begin : g_lane
      logic [PW-1:0] a;
      logic [PW-1:0] b;

      assign a             = i_old[sel[k]][p];
      assign b             = i_sum[sel[k]][p];
      assign pois_in[k][p] = a[ACC_DW] | b[ACC_DW];

      ri_fp32_add #(
          .STAGES(FACC_LAT)
      ) u_add (
          .i_clk(add_gclk),
          .i_en (i_en),
          .i_a  (a[ACC_DW-1:0]),
          .i_b  (b[ACC_DW-1:0]),
          .o_sum(sum[k][p])
      );
    end
  end

  always_ff @(posedge add_gclk) begin
    if (i_en) begin
      pois_r[0] <= pois_in;
      sel_r[0]  <= sel;
      for (int unsigned k = 1; k < FACC_LAT; k++) begin
        pois_r[k] <= pois_r[k-1];
        sel_r[k]  <= sel_r[k-1];
      end
    end
  end

  // ------------------------------------------------------------ placement
  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        o_new[r][p] = {pois_r[FACC_LAT-1][0][p], sum[0][p]};
        for (int unsigned k = 1; k < NA; k++) begin
          if (32'(sel_r[FACC_LAT-1][k]) == r) begin
            o_new[r][p] = {pois_r[FACC_LAT-1][k][p], sum[k][p]};
          end
        end
      end
    end
  end

  // ------------------------------------------------------------ parameter checks
  if (ACC_DW != 32) begin : g_bad_dw
    $error("ri_acc_facc: accumulator words are binary32");
  end
  if (NA != 1 && NA != R) begin : g_bad_na
    $error("ri_acc_facc: one adder per lane or one per row");
  end

endmodule
