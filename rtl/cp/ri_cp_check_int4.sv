// ri_cp_check_int4: INT4-weight part of the descriptor check for a compute command with
// wt_int4 (data formats chapter, Scale table and Descriptors; command processor chapter,
// codes 0x70..0x73). With G = 32 << wt_gsel and NG = ceil(K/G) = (kc_total + G/4 - 1)
// >> log2(G/4) (a shift), it flags wt_gsel > 3, scale_pitch not a multiple of 8,
// scale_pitch < 8*NG and a table end S + (BR-1)*scale_pitch + 8*NG above the scratchpad
// size, and gives the table range [S, end) to the band check (code 0x5C). The product
// (BR-1)*scale_pitch comes from its own sequential multiplier (12 steps), started with
// the caller's multipliers, so it is complete before their 16 steps end and the INT4
// checks add no check cycle. Timing, all from the caller's states: i_start (CK_DEC)
// registers the field flags and starts the multiplier; i_sum (CK_SUM, i_kc_total valid)
// registers NG and S + (BR-1)*scale_pitch; i_fin (CK_FIN) registers the pitch and range
// flags and the table end. The head (i_desc) is stable from i_start to i_fin. Outputs
// are registers, held until the next i_start; they are meaningful only for a compute
// command with wt_int4 (the caller gates them). o_sc_lo is valid from the cycle after
// i_start.
module ri_cp_check_int4
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG  = CFG_VISION,
    parameter  int unsigned OV_W = 40,          // width of the table range bounds
    localparam int unsigned NF   = 4            // checks 0x70..0x73 (bit 0: 0x70)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_start,     // CK_DEC: decode, start the multiplier
    input  logic                 i_sum,       // CK_SUM: i_kc_total valid
    input  logic                 i_fin,       // CK_FIN
    /* verilator lint_off UNUSEDSIGNAL */  // the other fields are checked by ri_cp_check
    input  cmp_desc_t            i_desc,      // queue head, stable from i_start to i_fin
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [    15:0] i_kc_total,  // tile columns kh*kw*Cp/4 (with i_sum)
    output logic      [  NF-1:0] o_fail,      // failing checks, in check order
    output logic      [OV_W-1:0] o_sc_lo,     // scale table [o_sc_lo, o_sc_hi), bytes
    output logic      [OV_W-1:0] o_sc_hi      //   (valid from the cycle after i_fin)
);

  localparam int unsigned BR_W = 14;  // (out_c - 1) >> 2, block rows minus one
  localparam int unsigned PI_W = 12;  // scale_pitch field
  localparam int unsigned PR_W = BR_W + PI_W;  // (BR-1) * scale_pitch
  localparam int unsigned NG_W = 14;  // NG <= (65535 + 63) >> 3
  localparam int unsigned SB_SH = 8;  // scale_base is in 256-byte units
  localparam int unsigned END_W = 28;  // S + (BR-1)*pitch + 8*NG < 2^20 + 2^26 + 2^17

  typedef enum int unsigned {
    I_GSEL,   // 0x70
    I_ALIGN,  // 0x71
    I_PITCH,  // 0x72
    I_RANGE,  // 0x73
    I_NUM
  } int4_fail_e;

  logic              gsel_bad_r;
  logic              align_bad_r;
  logic              pitch_bad_r;
  logic              range_bad_r;
  logic [       1:0] gsel_r;  // log2(G/32); wt_gsel > 3 fails first, so two bits
  logic [  NG_W-1:0] ng_r;  // weight groups per output channel
  logic [ END_W-1:0] sp_r;  // S + (BR-1) * scale_pitch
  logic [ END_W-1:0] end_r;  // table end
  logic [SPM_AW-1:0] sc_lo_r;  // S = 256 * scale_base
  logic              mul_busy;
  logic [  PR_W-1:0] mul_prod;
  logic [      16:0] kc_round;  // kc_total + G/4 - 1
  logic [  NG_W+2:0] ng8;  // 8 * NG

  // (BR-1) * scale_pitch: BR - 1 = ceil(out_c/4) - 1 = (out_c - 1) >> 2 for out_c >= 1
  // (out_c == 0 fails earlier).
  ri_cp_mul #(
      .A_W(BR_W),
      .B_W(PI_W)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_a    (BR_W'((i_desc.out_c - 16'd1) >> 2)),
      .i_b    (i_desc.scale_pitch),
      .o_busy (mul_busy),
      .o_prod (mul_prod)
  );

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      gsel_bad_r  <= (3'(i_desc.wt_gsel) > 3'(GSEL_MAX));
      align_bad_r <= (i_desc.scale_pitch[2:0] != 3'd0);
      gsel_r      <= i_desc.wt_gsel[1:0];
      sc_lo_r     <= SPM_AW'(i_desc.scale_base) << SB_SH;
    end
  end

  // NG = (kc_total + G/4 - 1) >> log2(G/4), G/4 = 8 << gsel: a 17-bit add and a
  // four-way shift.
  assign kc_round = 17'(i_kc_total) + ((17'd8 << gsel_r) - 17'd1);
  assign ng8      = (NG_W + 3)'(ng_r) << 3;

  always_ff @(posedge i_clk) begin
    if (i_sum) begin
      ng_r <= NG_W'(kc_round >> (3'd3 + 3'(gsel_r)));
      sp_r <= END_W'(sc_lo_r) + END_W'(mul_prod);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fin) begin
      pitch_bad_r <= ((NG_W + 3)'(i_desc.scale_pitch) < ng8);
      end_r       <= sp_r + END_W'(ng8);
      range_bad_r <= (sp_r + END_W'(ng8)) > END_W'(CFG.SPM_BYTES);
    end
  end

  always_comb begin
    o_fail          = '0;
    o_fail[I_GSEL]  = gsel_bad_r;
    o_fail[I_ALIGN] = align_bad_r;
    o_fail[I_PITCH] = pitch_bad_r;
    o_fail[I_RANGE] = range_bad_r;
  end

  assign o_sc_lo = OV_W'(sc_lo_r);
  assign o_sc_hi = OV_W'(end_r);

  // ------------------------------------------------------------ elaboration checks
  if (NF != I_NUM || OV_W < END_W || CFG.SPM_BYTES >= (1 << END_W)) begin : g_bad_cfg
    $error("ri_cp_check_int4: widths do not match the descriptor fields or the scratchpad");
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  // The product is complete when NG and the partial sum are registered.
  a_mul_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum |-> !mul_busy);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum |-> !i_start && !i_fin);
`endif

endmodule
