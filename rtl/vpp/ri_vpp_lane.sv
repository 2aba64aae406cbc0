// ri_vpp_lane: one post-processor lane, INT8 requantization and activation of one
// accumulator value per cycle (numerics chapter, requantization steps 1-6):
//   st1  a = acc + bias (INT32, wraps)
//   st2  four 17 x 17 signed partial products of a * mult (16-bit halves)
//   st3  middle sum and low word of the 64-bit product
//   st4  high word: t = a * mult exact
//   st5  q = t >>> shift, round bit t[shift-1]
//   st6  r = q + round bit, y = clamp(r + out_zp, -128, 127) (q saturated first to 12
//        bits, which cannot change the clamped result)
//   st7  residual add (placeholder stage: residual_en is rejected this release)
//   st8  activation: none, ReLU max(y, out_zp), clipped ReLU min(max(y, lo), hi)
// Latency: 8 cycles. Stage k loads when i_vld[k-1]; no handshake, no stall. Parameters
// arrive at the stage that uses them from the shared row pipeline (ri_vpp_pipe).
module ri_vpp_lane
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    localparam int unsigned NST = 8
) (
    input  logic           i_clk,
    input  logic [NST-1:0] i_vld,      // [k-1]: stage k loads
    // stage 0
    input  logic [   31:0] i_acc,
    input  logic           i_poison,
    input  logic [   31:0] i_bias,
    // stage 1
    input  logic [   31:0] i_mult,
    // stage 4
    input  logic [    5:0] i_shift,
    // stage 5
    input  logic [    7:0] i_zp5,
    // stage 7
    input  logic [    1:0] i_act,
    input  logic [    7:0] i_zp7,
    input  logic [    7:0] i_clip_lo,
    input  logic [    7:0] i_clip_hi,
    // stage 8
    output logic [    7:0] o_y,
    output logic           o_poison
);

  localparam int unsigned SAT_W = 12;  // width q is saturated to before rounding

  logic [NST:1] pois_r;

  always_ff @(posedge i_clk) begin
    if (i_vld[0]) pois_r[1] <= i_poison;
    for (int unsigned k = 2; k <= NST; k++) begin
      if (i_vld[k-1]) pois_r[k] <= pois_r[k-1];
    end
  end

  // ------------------------------------------------------------ st1: bias
  logic [31:0] a_r;
  always_ff @(posedge i_clk) begin
    if (i_vld[0]) begin
      a_r <= i_acc + i_bias;
    end
  end

  // ------------------------------------------------------------ st2: partial products
  logic signed [16:0] a_hi;
  logic signed [16:0] a_lo;
  logic signed [16:0] m_hi;
  logic signed [16:0] m_lo;
  logic        [31:0] p_ll_r;  // a_lo * m_lo, an unsigned 32-bit value
  logic signed [33:0] p_lh_r;  // a_lo * m_hi
  logic signed [33:0] p_hl_r;  // a_hi * m_lo
  logic signed [31:0] p_hh_r;  // a_hi * m_hi, within 32 signed bits

  assign a_hi = {a_r[31], a_r[31:16]};
  assign a_lo = {1'b0, a_r[15:0]};
  assign m_hi = {i_mult[31], i_mult[31:16]};
  assign m_lo = {1'b0, i_mult[15:0]};

  always_ff @(posedge i_clk) begin
    if (i_vld[1]) begin
      p_ll_r <= 32'(a_lo * m_lo);
      p_lh_r <= a_lo * m_hi;
      p_hl_r <= a_hi * m_lo;
      p_hh_r <= 32'(a_hi * m_hi);
    end
  end

  // ------------------------------------------------------------ st3: middle and low word
  // t = p_hh * 2^32 + (p_lh + p_hl) * 2^16 + p_ll
  logic signed [34:0] mid;
  logic        [32:0] lo_sum;
  logic signed [18:0] mid_hi_r;
  logic        [31:0] t_lo_r;
  logic               carry_r;
  logic signed [31:0] p_hh2_r;

  assign mid    = 35'(p_lh_r) + 35'(p_hl_r);
  assign lo_sum = {1'b0, p_ll_r} + {1'b0, mid[15:0], 16'h0};

  always_ff @(posedge i_clk) begin
    if (i_vld[2]) begin
      mid_hi_r <= mid[34:16];
      t_lo_r   <= lo_sum[31:0];
      carry_r  <= lo_sum[32];
      p_hh2_r  <= p_hh_r;
    end
  end

  // ------------------------------------------------------------ st4: high word
  logic signed [63:0] t_r;
  logic        [31:0] t_hi;

  assign t_hi = p_hh2_r + 32'(mid_hi_r) + 32'(carry_r);

  always_ff @(posedge i_clk) begin
    if (i_vld[3]) begin
      t_r <= {t_hi, t_lo_r};
    end
  end

  // ------------------------------------------------------------ st5: shift
  logic signed [63:0] q_r;
  logic               rbit_r;

  always_ff @(posedge i_clk) begin
    if (i_vld[4]) begin
      q_r    <= t_r >>> i_shift;
      rbit_r <= (i_shift != 6'd0) && t_r[i_shift-6'd1];
    end
  end

  // ------------------------------------------------------------ st6: round, zero point, clamp
  logic signed [SAT_W-1:0] q_sat;
  logic signed [SAT_W+1:0] y_wide;
  logic        [      7:0] y6_r;

  always_comb begin
    if (q_r > 64'(2 ** (SAT_W - 1) - 1)) begin
      q_sat = SAT_W'(2 ** (SAT_W - 1) - 1);
    end else if (q_r < -64'(2 ** (SAT_W - 1))) begin
      q_sat = SAT_W'(-(2 ** (SAT_W - 1)));
    end else begin
      q_sat = q_r[SAT_W-1:0];
    end
    y_wide = (SAT_W + 2)'(q_sat) + (SAT_W + 2)'(rbit_r) + (SAT_W + 2)'($signed(i_zp5));
  end

  always_ff @(posedge i_clk) begin
    if (i_vld[5]) begin
      if (y_wide > 127) begin
        y6_r <= 8'h7F;
      end else if (y_wide < -128) begin
        y6_r <= 8'h80;
      end else begin
        y6_r <= y_wide[7:0];
      end
    end
  end

  // ------------------------------------------------------------ st7: residual (reserved)
  logic [7:0] y7_r;
  always_ff @(posedge i_clk) begin
    if (i_vld[6]) begin
      y7_r <= y6_r;
    end
  end

  // ------------------------------------------------------------ st8: activation
  logic signed [7:0] y7;
  logic signed [7:0] y_act;
  logic        [7:0] y8_r;

  assign y7 = $signed(y7_r);

  always_comb begin
    unique case (act_e'(i_act))
      ACT_RELU: y_act = (y7 < $signed(i_zp7)) ? $signed(i_zp7) : y7;
      ACT_CLIP: begin
        y_act = (y7 < $signed(i_clip_lo)) ? $signed(i_clip_lo) : y7;
        y_act = (y_act > $signed(i_clip_hi)) ? $signed(i_clip_hi) : y_act;
      end
      default:  y_act = y7;  // ACT_NONE; ACT_PWL is rejected this release
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_vld[7]) begin
      y8_r <= y_act;
    end
  end

  assign o_y      = y8_r;
  assign o_poison = pois_r[NST];

endmodule
