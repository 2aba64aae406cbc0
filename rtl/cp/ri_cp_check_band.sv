// ri_cp_check_band: band-streaming part of the descriptor check for a compute command
// with ext_io (data formats chapter, Descriptors). Makes the checks 0x50..0x5C and
// decodes the band fields (cp_stream_t) from the queue head, which the caller holds
// stable from i_start until it takes the result. Products come from four sequential
// multipliers in two rounds: round 1 the row sizes and band sizes of the checks, round 2
// the band steps, the band pixel count and the residual extent; no divide. Every range
// is computed wide enough not to wrap.
// Handshake: i_start (one cycle, unit idle) starts a check; o_done rises when o_fail and
// o_stream are valid; both are registers (or the multipliers' products) and hold until
// the next i_start, so the head may be popped meanwhile. i_wt_val_base (the unwrapped
// weight value-array base) must be valid from the fourth cycle after i_start on, the
// scale table range i_sc_lo/i_sc_hi (wt_int4, from ri_cp_check_int4) from round 2 on.
// Latency: o_done high 37 cycles after i_start.
module ri_cp_check_band
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_VISION,
    parameter  int unsigned WT_W   = 24,          // width of the unwrapped weight addresses
    parameter  int unsigned OV_W   = 40,          // width of every range bound (no wrap)
    localparam int unsigned FAIL_N = 13           // band-streaming checks 0x50..0x5C
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // check request
    input  logic                    i_start,        // start a check of i_desc
    /* verilator lint_off UNUSEDSIGNAL */  // the other fields are checked by ri_cp_check
    input  cmp_desc_t               i_desc,         // queue head, stable during the check
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  WT_W-1:0] i_wt_val_base,  // value-array base V, not wrapped
    input  logic       [  OV_W-1:0] i_sc_lo,        // wt_int4: scale table [lo, hi)
    input  logic       [  OV_W-1:0] i_sc_hi,
    // result
    output logic                    o_done,         // o_fail and o_stream valid
    output logic       [FAIL_N-1:0] o_fail,         // failing checks 0x50..0x5C (bit 0: 0x50)
    output cp_stream_t              o_stream        // decoded band fields
);

  localparam int unsigned MUL_A_W = SPM_AW;
  localparam int unsigned MUL_B_W = 16;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int unsigned MUL_N = 4;
  localparam int unsigned BUF_W = 12;  // buffer address and size fields, 256-byte units
  localparam int unsigned UNIT_W = BUF_W + 2;  // buffer + 2 * size, 256-byte units
  localparam int unsigned UNIT_SH = 8;  // log2 of the 256-byte buffer unit
  localparam int unsigned SPM_UNITS = CFG.SPM_BYTES / 256;  // scratchpad, 256-byte units
  localparam int unsigned ROW_MAX = 65535;  // bytes of one DMA row
  // Resident regions that no buffer region may overlap.
  localparam int unsigned R_WT = 0;  // weight image
  localparam int unsigned R_PAR = 1;  // parameter records and activation table
  localparam int unsigned R_RES = 2;  // residual tensor
  localparam int unsigned R_SC = 3;  // scale table (wt_int4)
  localparam int unsigned R_NUM = 4;
  localparam logic [9:0] PWL_BYTES = 10'(PWL_ENTRIES * PWL_ENT_BYTES);

  // Failing-check flags, in check order.
  typedef enum int unsigned {
    B_BAND_ROWS,
    B_OUT_PITCH,
    B_IN_ROW,
    B_OUT_ROW,
    B_IN_BUF_RANGE,
    B_OUT_BUF_RANGE,
    B_IN_BUF_SIZE,
    B_OUT_BUF_SIZE,
    B_BUF_OVERLAP,
    B_BUF_WEIGHTS,
    B_BUF_PARAMS,
    B_BUF_RESIDUAL,
    B_BUF_SCALES,
    B_NUM
  } band_fail_e;

  typedef enum logic [2:0] {
    BD_IDLE,  // wait for i_start (decode registers load on it)
    BD_LOAD,  // start round 1
    BD_MUL1,  // round 1 runs; buffer ranges and overlaps settle; at its end round 2 starts
    BD_MUL2,  // round 2 runs; the weight image end and its overlap settle
    BD_SUM    // residual and scale table overlaps
  } bd_state_e;

  // Non-empty half-open ranges [a_lo, a_hi) and [b_lo, b_hi) share a byte. Every range
  // compared is non-empty once the earlier checks pass (buffer sizes >= 1, out_c >= 1,
  // out_pix_pitch = out_c * e), and only then is an overlap check reported.
  function automatic logic overlap(input logic [OV_W-1:0] a_lo, input logic [OV_W-1:0] a_hi,
                                   input logic [OV_W-1:0] b_lo, input logic [OV_W-1:0] b_hi);
    return (a_lo < b_hi) && (b_lo < a_hi);
  endfunction

  // ------------------------------------------------------------ state
  bd_state_e                           state_r;
  bd_state_e                           state_nxt;
  logic                                done_r;
  logic                                done_nxt;
  logic                                s2;  // stride 2

  // decode registers (loaded with i_start)
  logic      [      15:0]              in_span_r;
  logic                                rows_bad_r;
  logic                                pitch_bad_r;
  logic      [UNIT_W-1:0]              in_end_u_r;  // in_buf + 2 * in_buf_size
  logic      [UNIT_W-1:0]              out_end_u_r;
  logic      [ BUF_W-1:0]              in_mid_u_r;  // in_buf + in_buf_size (buffer 1)
  logic      [ BUF_W-1:0]              out_mid_u_r;
  logic      [  OV_W-1:0]              par_end_r;  // end of the parameter records
  logic      [AXI_AW-1:0]              pad_off_r;  // pad_top * in_row_pitch
  logic      [AXI_AW-1:0]              ext_in_r;  // band fields held for o_stream
  logic      [AXI_AW-1:0]              ext_out_r;
  logic      [ BUF_W-1:0]              in_buf_r;
  logic      [ BUF_W-1:0]              out_buf_r;
  logic      [ BUF_W-1:0]              band_rows_r;
  logic                                s2_r;

  // buffer regions and range checks (registered during round 1)
  logic      [  OV_W-1:0]              in_lo;  // input buffer region [in_lo, in_hi)
  logic      [  OV_W-1:0]              in_hi;
  logic      [  OV_W-1:0]              out_lo;  // output buffer region
  logic      [  OV_W-1:0]              out_hi;
  logic                                buf_ovl;
  logic      [ R_NUM-1:0][   OV_W-1:0] rgn_lo;  // resident regions [rgn_lo, rgn_hi)
  logic      [ R_NUM-1:0][   OV_W-1:0] rgn_hi;
  logic      [ R_NUM-1:0]              rgn_ovl;  // a buffer region overlaps the region
  logic                                in_rng_bad_r;
  logic                                out_rng_bad_r;
  logic                                buf_ovl_r;
  logic                                par_ovl_r;

  // round 1 results
  logic      [      15:0]              in_row_r;  // in_w * in_pix_pitch (checked)
  logic      [      31:0]              out_row_r;  // out_w * out_pix_pitch
  logic                                in_row_bad_r;
  logic                                out_row_bad_r;
  logic                                in_size_bad_r;
  logic                                out_size_bad_r;

  // round 2 results and weight overlap (settled during round 2)
  logic      [  OV_W-1:0]              res_end_r;
  logic      [  OV_W-1:0]              wt_end_r;
  logic                                wt_ovl_r;
  logic                                res_ovl_r;
  logic                                sc_ovl_r;

  // multipliers
  logic                                mul_start;
  logic                                mul_busy;
  logic      [ MUL_N-1:0]              mul_busy_v;
  logic      [ MUL_N-1:0][MUL_A_W-1:0] mul_a;
  logic      [ MUL_N-1:0][MUL_B_W-1:0] mul_b;
  logic      [ MUL_N-1:0][MUL_P_W-1:0] mul_p;
  logic                                r1_end;  // last cycle of round 1
  logic                                r2_end;  // last cycle of round 2

  assign s2       = (i_desc.stride == 2'd2);
  assign mul_busy = |mul_busy_v;
  assign r1_end   = (state_r == BD_MUL1) && !mul_busy;
  assign r2_end   = (state_r == BD_MUL2) && !mul_busy;

  // ------------------------------------------------------------ FSM
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      BD_IDLE: state_nxt = i_start ? BD_LOAD : BD_IDLE;
      BD_LOAD: state_nxt = BD_MUL1;
      BD_MUL1: state_nxt = r1_end ? BD_MUL2 : BD_MUL1;
      BD_MUL2: state_nxt = r2_end ? BD_SUM : BD_MUL2;
      BD_SUM:  state_nxt = BD_IDLE;
      default: state_nxt = BD_IDLE;
    endcase
  end

  always_comb begin
    done_nxt = done_r;
    if (i_start) begin
      done_nxt = 1'b0;
    end else if (state_r == BD_SUM) begin
      done_nxt = 1'b1;
    end
  end

  assign mul_start = (state_r == BD_LOAD) || r1_end;

  // ------------------------------------------------------------ decode registers
  // Input rows of a band: (band_rows-1)*stride + dil*(kh-1) + 1 (band_rows = 0 fails
  // first, so its wrapped value is never used). Buffer ends in 256-byte units; the
  // parameter records with the activation table; pad_top * in_row_pitch as shifted adds.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      in_span_r   <= ((16'(i_desc.band_rows) - 16'd1) << s2) +
                     16'(7'(i_desc.dil) * 7'(i_desc.kh - 3'd1)) + 16'd1;
      rows_bad_r <= (i_desc.band_rows == '0);
      pitch_bad_r <= (17'(i_desc.out_pix_pitch) != (17'(i_desc.out_c) << i_desc.out_fmt));
      in_end_u_r <= UNIT_W'(i_desc.in_buf) + (UNIT_W'(i_desc.in_buf_size) << 1);
      out_end_u_r <= UNIT_W'(i_desc.out_buf) + (UNIT_W'(i_desc.out_buf_size) << 1);
      in_mid_u_r <= i_desc.in_buf + i_desc.in_buf_size;
      out_mid_u_r <= i_desc.out_buf + i_desc.out_buf_size;
      par_end_r   <= OV_W'(i_desc.param_base) + (OV_W'(i_desc.out_c) << 4) +
                     ((i_desc.act == ACT_PWL) ? OV_W'(PWL_BYTES) : '0);
      pad_off_r   <= (i_desc.pad_top[0] ? AXI_AW'(i_desc.in_row_pitch) : '0) +
                     (i_desc.pad_top[1] ? (AXI_AW'(i_desc.in_row_pitch) << 1) : '0) +
                     (i_desc.pad_top[2] ? (AXI_AW'(i_desc.in_row_pitch) << 2) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      ext_in_r    <= {i_desc.ext_in_hi, i_desc.in_base_hi, i_desc.in_base};
      ext_out_r   <= {i_desc.ext_out_hi, i_desc.out_base_hi, i_desc.out_base};
      in_buf_r    <= i_desc.in_buf;
      out_buf_r   <= i_desc.out_buf;
      band_rows_r <= i_desc.band_rows;
      s2_r        <= s2;
    end
  end

  // ------------------------------------------------------------ range checks
  // Buffer regions in bytes; overlaps of each region with the other one, the weight
  // image, the parameter records and the residual tensor.
  assign in_lo         = OV_W'(i_desc.in_buf) << UNIT_SH;
  assign in_hi         = OV_W'(in_end_u_r) << UNIT_SH;
  assign out_lo        = OV_W'(i_desc.out_buf) << UNIT_SH;
  assign out_hi        = OV_W'(out_end_u_r) << UNIT_SH;
  assign buf_ovl       = overlap(in_lo, in_hi, out_lo, out_hi);

  assign rgn_lo[R_WT]  = OV_W'(i_desc.wt_base);
  assign rgn_hi[R_WT]  = wt_end_r;
  assign rgn_lo[R_PAR] = OV_W'(i_desc.param_base);
  assign rgn_hi[R_PAR] = par_end_r;
  assign rgn_lo[R_RES] = OV_W'(i_desc.res_base);
  assign rgn_hi[R_RES] = res_end_r;
  assign rgn_lo[R_SC]  = i_sc_lo;
  assign rgn_hi[R_SC]  = i_sc_hi;

  always_comb begin
    for (int r = 0; r < R_NUM; r++) begin
      rgn_ovl[r] = overlap(in_lo, in_hi, rgn_lo[r], rgn_hi[r]) ||
          overlap(out_lo, out_hi, rgn_lo[r], rgn_hi[r]);
    end
  end

  // Recomputed every round-1 cycle from the decode registers and the head.
  always_ff @(posedge i_clk) begin
    if (state_r == BD_MUL1) begin
      in_rng_bad_r  <= (i_desc.in_buf_size == '0) || (32'(in_end_u_r) > SPM_UNITS);
      out_rng_bad_r <= (i_desc.out_buf_size == '0) || (32'(out_end_u_r) > SPM_UNITS);
      buf_ovl_r     <= buf_ovl;
      par_ovl_r     <= rgn_ovl[R_PAR];
    end
  end

  // ------------------------------------------------------------ multipliers
  // Round 1 (loaded in BD_LOAD): in_w * in_pix_pitch, out_w * out_pix_pitch,
  // min(in_span, in_h) * in_row_pitch, min(band_rows, out_h) * out_row_pitch.
  // Round 2 (loaded at the end of round 1): band_rows * in_row_pitch (the input step
  // before the stride), band_rows * out_row_pitch, band_rows * out_w and
  // (out_h - 1) * out_row_pitch (residual extent).
  always_comb begin
    if (state_r == BD_LOAD) begin
      mul_a[0] = MUL_A_W'(i_desc.in_pix_pitch);
      mul_b[0] = i_desc.in_w;
      mul_a[1] = MUL_A_W'(i_desc.out_pix_pitch);
      mul_b[1] = i_desc.out_w;
      mul_a[2] = i_desc.in_row_pitch;
      mul_b[2] = (in_span_r < i_desc.in_h) ? in_span_r : i_desc.in_h;
      mul_a[3] = i_desc.out_row_pitch;
      mul_b[3] = (16'(i_desc.band_rows) < i_desc.out_h) ? 16'(i_desc.band_rows) : i_desc.out_h;
    end else begin
      mul_a[0] = i_desc.in_row_pitch;
      mul_b[0] = 16'(i_desc.band_rows);
      mul_a[1] = i_desc.out_row_pitch;
      mul_b[1] = 16'(i_desc.band_rows);
      mul_a[2] = MUL_A_W'(i_desc.out_w);
      mul_b[2] = 16'(i_desc.band_rows);
      mul_a[3] = i_desc.out_row_pitch;
      mul_b[3] = i_desc.out_h - 16'd1;
    end
  end

  for (genvar m = 0; m < MUL_N; m++) begin : g_mul
    ri_cp_mul #(
        .A_W(MUL_A_W),
        .B_W(MUL_B_W)
    ) u_mul (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_start(mul_start),
        .i_a    (mul_a[m]),
        .i_b    (mul_b[m]),
        .o_busy (mul_busy_v[m]),
        .o_prod (mul_p[m])
    );
  end

  // Round 1 products are taken in the cycle round 2 loads its operands.
  always_ff @(posedge i_clk) begin
    if (r1_end) begin
      in_row_r       <= mul_p[0][15:0];
      out_row_r      <= mul_p[1][31:0];
      in_row_bad_r   <= (mul_p[0] > MUL_P_W'(ROW_MAX));
      out_row_bad_r  <= (mul_p[1] > MUL_P_W'(ROW_MAX));
      in_size_bad_r  <= (mul_p[2] > (MUL_P_W'(i_desc.in_buf_size) << UNIT_SH));
      out_size_bad_r <= (mul_p[3] > (MUL_P_W'(i_desc.out_buf_size) << UNIT_SH));
    end
  end

  // Weight image end V + wt_val_bytes and its overlap, settled in two register stages of
  // round 2 (17 cycles).
  always_ff @(posedge i_clk) begin
    if (state_r == BD_MUL2) begin
      wt_end_r <= OV_W'(i_wt_val_base) + OV_W'(i_desc.wt_val_bytes);
      wt_ovl_r <= rgn_ovl[R_WT];
    end
  end

  // The residual extent res_base + (out_h-1)*out_row_pitch + out_w*out_pix_pitch (two
  // adds). The other round 2 products stay in the multipliers until the next start.
  always_ff @(posedge i_clk) begin
    if (r2_end) begin
      res_end_r <= OV_W'(i_desc.res_base) + OV_W'(mul_p[3]) + OV_W'(out_row_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == BD_SUM) begin
      res_ovl_r <= i_desc.residual_en && rgn_ovl[R_RES];
      sc_ovl_r  <= i_desc.wt_int4 && rgn_ovl[R_SC];
    end
  end

  // ------------------------------------------------------------ result
  always_comb begin
    o_fail                  = '0;
    o_fail[B_BAND_ROWS]     = rows_bad_r;
    o_fail[B_OUT_PITCH]     = pitch_bad_r;
    o_fail[B_IN_ROW]        = in_row_bad_r;
    o_fail[B_OUT_ROW]       = out_row_bad_r;
    o_fail[B_IN_BUF_RANGE]  = in_rng_bad_r;
    o_fail[B_OUT_BUF_RANGE] = out_rng_bad_r;
    o_fail[B_IN_BUF_SIZE]   = in_size_bad_r;
    o_fail[B_OUT_BUF_SIZE]  = out_size_bad_r;
    o_fail[B_BUF_OVERLAP]   = buf_ovl_r;
    o_fail[B_BUF_WEIGHTS]   = wt_ovl_r;
    o_fail[B_BUF_PARAMS]    = par_ovl_r;
    o_fail[B_BUF_RESIDUAL]  = res_ovl_r;
    o_fail[B_BUF_SCALES]    = sc_ovl_r;
  end

  always_comb begin
    o_stream               = '0;
    o_stream.ext_io        = 1'b1;
    o_stream.ext_in        = ext_in_r;
    o_stream.ext_out       = ext_out_r;
    o_stream.in_buf0       = {in_buf_r, UNIT_SH'(0)};
    o_stream.in_buf1       = {in_mid_u_r, UNIT_SH'(0)};
    o_stream.out_buf0      = {out_buf_r, UNIT_SH'(0)};
    o_stream.out_buf1      = {out_mid_u_r, UNIT_SH'(0)};
    o_stream.band_rows     = band_rows_r;
    o_stream.in_span       = in_span_r;
    o_stream.in_row_bytes  = in_row_r;
    o_stream.out_row_bytes = out_row_r[15:0];
    o_stream.band_pix      = mul_p[2][31:0];
    o_stream.in_step       = AXI_AW'(mul_p[0]) << s2_r;
    o_stream.out_step      = AXI_AW'(mul_p[1]);
    o_stream.in_pad_off    = pad_off_r;
  end

  assign o_done = done_r;

  // ------------------------------------------------------------ registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BD_IDLE;
      done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= done_nxt;
    end
  end

  // ------------------------------------------------------------ elaboration checks
  if (FAIL_N != B_NUM || SPM_AW != BUF_W + UNIT_SH || CFG.SPM_BYTES % 256 != 0 ||
      CFG.SPM_BYTES > (1 << SPM_AW) || WT_W + 1 > OV_W) begin : g_bad_cfg
    $error("ri_cp_check_band: widths do not match the descriptor fields or the scratchpad");
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == BD_IDLE);
  a_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> state_r == BD_IDLE);
  a_muls_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_busy |-> &mul_busy_v);
  // i_wt_val_base settles before round 2, which reads it.
  a_wt_base_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == BD_MUL2 |-> $stable(
      i_wt_val_base
  ));
  // The scale table range has settled before the last stage reads it.
  a_sc_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == BD_SUM |-> $stable(
      {i_sc_lo, i_sc_hi}
  ));
  a_stream_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !i_start |=> $stable(
      o_stream
  ) && $stable(
      o_fail
  ));
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != BD_IDLE |-> $stable(i_desc));
`endif

endmodule
