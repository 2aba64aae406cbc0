// ri_cp_mul: unsigned sequential shift-add multiplier, one multiplier bit per cycle.
// i_start loads the operands; o_prod = i_a * i_b is valid from B_W cycles after
// i_start (o_busy low) until the next i_start. One A_W+B_W-bit add per cycle. Used by
// the descriptor check for the DMA scratchpad extent, the output pixel count and the
// tile-column count, none of which is on a throughput path.
module ri_cp_mul #(
    parameter  int unsigned A_W = 20,
    parameter  int unsigned B_W = 16,
    localparam int unsigned P_W = A_W + B_W,
    localparam int unsigned C_W = $clog2(B_W + 1)
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_start,  // load operands, start
    input  logic [A_W-1:0] i_a,      // multiplicand
    input  logic [B_W-1:0] i_b,      // multiplier
    output logic           o_busy,   // product not yet complete
    output logic [P_W-1:0] o_prod    // product, valid while !o_busy after a start
);

  logic [C_W-1:0] cnt_r;
  logic [C_W-1:0] cnt_nxt;
  logic [P_W-1:0] mcand_r;
  logic [P_W-1:0] mcand_nxt;
  logic [B_W-1:0] mplier_r;
  logic [B_W-1:0] mplier_nxt;
  logic [P_W-1:0] acc_r;
  logic [P_W-1:0] acc_nxt;
  logic           step;

  assign step = (cnt_r != '0);

  always_comb begin
    cnt_nxt    = cnt_r;
    mcand_nxt  = mcand_r;
    mplier_nxt = mplier_r;
    acc_nxt    = acc_r;
    if (i_start) begin
      cnt_nxt    = C_W'(B_W);
      mcand_nxt  = P_W'(i_a);
      mplier_nxt = i_b;
      acc_nxt    = '0;
    end else if (step) begin
      cnt_nxt    = cnt_r - C_W'(1);
      mcand_nxt  = mcand_r << 1;
      mplier_nxt = mplier_r >> 1;
      acc_nxt    = mplier_r[0] ? acc_r + mcand_r : acc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start || step) begin
      mcand_r  <= mcand_nxt;
      mplier_r <= mplier_nxt;
      acc_r    <= acc_nxt;
    end
  end

  assign o_busy = step;
  assign o_prod = acc_r;

  if (A_W < 1 || B_W < 1) begin : g_bad_width
    $error("ri_cp_mul: operand widths must be at least 1");
  end

`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
`endif

endmodule
