// ri_acc_rmw_add: stage U of one lane slice's read-modify-write pipeline (ri_acc_rmw):
// the row sums aligned to stage U (INT8: RED_LAT cycles after the port cycle, delayed by
// U - RED_LAT registers; BF16 quad sums arrive at U), the INT32 accumulate loop (one
// forwarding mux and one 32-bit add per word into the result register) and the FP32
// accumulate loop (one forwarding mux in front of the two-stage adders, ri_acc_facc).
// Old value per row: the forward the caller selected one cycle early (i_m1: INT32 result
// register, i_m2: FP32 adder output), else the decoded row (i_dec_sel), else zero (+0.0).
// Latency: INT32 result one cycle after U (WI), FP32 result two (WF). The result
// register runs on a clock gated by an INT32 update at U. No handshake.
module ri_acc_rmw_add
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG     = CFG_VISION,
    localparam int unsigned L       = CFG.NUM_LANES,
    localparam int unsigned R       = ACC_ROWS,
    localparam int unsigned PW      = ACC_DW + 1,
    localparam int unsigned RED_LAT = (clog2(CFG.NUM_SLOTS) + 1) / 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,  // clock-gate test enable
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_flush,  // used by the row-sum delay registers (RED_LAT < U) only
    /* verilator lint_on UNUSEDSIGNAL */
    // INT8 row sums (RED_LAT cycles after the port cycle)
    input logic i_sum_valid,
    input logic [R-1:0][L-1:0][31:0] i_sum,
    input logic [R-1:0][L-1:0] i_sum_poison,
    // BF16 quad sums, placed by row (stage U)
    input logic [R-1:0][L-1:0][31:0] i_fsum,
    input logic [R-1:0][L-1:0] i_fsum_poison,
    // group at stage U
    input logic i_int_en,  // an INT32 update: load the result register
    input logic i_f_en,  // the FP32 adder pipeline advances (a BF16 update at U or WI)
    input logic [R-1:0] i_rmask,  // rows with products
    input logic [R-1:0] i_m1,  // INT32: the old value is the result register
    input logic [R-1:0] i_m2,  // FP32: the old value is the adder output
    input logic [R-1:0] i_dec_sel,  // the old value is the decoded row
    input logic [R-1:0][L-1:0][PW-1:0] i_dec,  // decoded rows (stage U-1 register)
    // results
    output logic o_sum_vld,  // INT8 row sums at stage U
    output logic [R-1:0][L-1:0][PW-1:0] o_old_int,  // INT32 old value
    output logic [R-1:0][L-1:0][PW-1:0] o_old_fp,  // FP32 old value
    output logic [R-1:0][L-1:0][PW-1:0] o_wb,  // INT32 result (WI)
    output logic [R-1:0][L-1:0][PW-1:0] o_fnew  // FP32 result (WF, adder output)
);

  localparam int unsigned U = (RED_LAT > 3) ? RED_LAT : 3;

  typedef logic [R-1:0][L-1:0][PW-1:0] entry_t;

  entry_t new_u;

  // ------------------------------------------------------------ row sums at stage U
  entry_t sum_u;  // INT8 row sums
  entry_t fsum_u;  // BF16 quad sums
  entry_t sum_m;  // row sums of the rows with products

  if (U == RED_LAT) begin : g_sum_direct
    always_comb begin
      for (int unsigned r = 0; r < R; r++) begin
        for (int unsigned p = 0; p < L; p++) begin
          sum_u[r][p] = {i_sum_poison[r][p], i_sum[r][p]};
        end
      end
    end
    assign o_sum_vld = i_sum_valid;
  end else begin : g_sum_delay
    localparam int unsigned D = U - RED_LAT;
    entry_t         dly_r[D];
    logic   [D-1:0] dv_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        dv_r <= '0;
      end else begin
        dv_r[0] <= i_sum_valid && !i_flush;
        for (int unsigned k = 1; k < D; k++) begin
          dv_r[k] <= dv_r[k-1] && !i_flush;
        end
      end
    end
    always_ff @(posedge i_clk) begin
      if (i_sum_valid) begin
        for (int unsigned r = 0; r < R; r++) begin
          for (int unsigned p = 0; p < L; p++) begin
            dly_r[0][r][p] <= {i_sum_poison[r][p], i_sum[r][p]};
          end
        end
      end
      for (int unsigned k = 1; k < D; k++) begin
        if (dv_r[k-1]) begin
          dly_r[k] <= dly_r[k-1];
        end
      end
    end
    assign sum_u     = dly_r[D-1];
    assign o_sum_vld = dv_r[D-1];
  end

  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        fsum_u[r][p] = {i_fsum_poison[r][p], i_fsum[r][p]};
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        sum_m[r][p] = i_rmask[r] ? sum_u[r][p] : '0;
      end
    end
  end

  // ------------------------------------------------------------ accumulate
  // INT32: one forwarding mux and one 32-bit add per word, the INT32 accumulate loop.
  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        if (i_m1[r]) begin
          o_old_int[r][p] = o_wb[r][p];
        end else if (i_dec_sel[r]) begin
          o_old_int[r][p] = i_dec[r][p];
        end else begin
          o_old_int[r][p] = '0;
        end
        new_u[r][p][ACC_DW-1:0] = o_old_int[r][p][ACC_DW-1:0] + sum_m[r][p][ACC_DW-1:0];
        new_u[r][p][ACC_DW]     = o_old_int[r][p][ACC_DW] | sum_m[r][p][ACC_DW];
      end
    end
  end

  logic wb_gclk;
  ri_clk_gate u_cg_wb (
      .i_clk    (i_clk),
      .i_en     (i_int_en),
      .i_test_en(i_test_en),
      .o_gclk   (wb_gclk)
  );

  always_ff @(posedge wb_gclk) begin
    if (i_int_en) begin
      o_wb <= new_u;
    end
  end

  // FP32: one forwarding mux in front of the two-stage adder, the FP32 accumulate loop.
  // A row never written is +0.0 (all zero bits, as for INT32).
  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        if (i_m2[r]) begin
          o_old_fp[r][p] = o_fnew[r][p];
        end else if (i_dec_sel[r]) begin
          o_old_fp[r][p] = i_dec[r][p];
        end else begin
          o_old_fp[r][p] = '0;
        end
      end
    end
  end

  ri_acc_facc #(
      .CFG(CFG)
  ) u_facc (
      .i_clk    (i_clk),
      .i_test_en(i_test_en),
      .i_en     (i_f_en),
      .i_rmask  (i_rmask),
      .i_old    (o_old_fp),
      .i_sum    (fsum_u),
      .o_new    (o_fnew)
  );


`ifndef SYNTHESIS
  // Pipeline alignment: the row sums arrive with an INT32 update (or a marker) only.
  a_sum_int :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_int_en |-> o_sum_vld)
  else $error("ri_acc_rmw_add: INT32 update at stage U without its row sums");
`endif

endmodule
