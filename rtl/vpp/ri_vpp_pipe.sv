// ri_vpp_pipe: the post-processor's row pipeline. One row (one output channel for the
// NUM_LANES pixels of a pixel group) enters per cycle with its parameter record; the
// control fields and the record travel in a shared pipeline beside NUM_LANES
// ri_vpp_lane instances, each stage feeding its lanes the parameter field it uses.
// The PWL table (keys, slopes, offsets) is static during a layer and feeds every lane.
// An FP8 output (out_fp8) reads the BF16-output record; its clipped-ReLU bounds are
// converted to FP8 once per row here (stage 16), beside the lanes.
// Latency: NST (17) cycles from i_valid to o_valid. No handshake and no stall: the
// issue logic admits a row only when the transpose buffer can take its results.
module ri_vpp_pipe
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned L = CFG.NUM_LANES,
    localparam int unsigned NST = 17,
    localparam int unsigned NE = PWL_ENTRIES,
    localparam int unsigned KW = 17
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    // row entering (stage 0)
    input  logic                       i_valid,
    input  logic                       i_first,       // first row of the job
    input  logic                       i_last,        // last row of the job
    input  logic      [ L-1:0]         i_lane_mask,   // lanes holding a pixel of the job
    input  logic      [ L-1:0]         i_comp_mask,   // lanes whose output word completes
    input  logic      [   1:0]         i_act,
    input  logic                       i_res_en,      // add the residual element
    input  ch_param_t                  i_param,
    input  logic      [ L-1:0][  31:0] i_acc,
    input  logic      [ L-1:0]         i_poison,
    input  logic                       i_fp_acc,      // binary32 accumulators (layer.fp_acc)
    input  logic                       i_out_fmt,     // output format of the layer
    input  logic                       i_out_fp8,     // FP8 output (out_fmt is INT8)
    input  logic                       i_out_e5m2,    // FP8 output format: 0 E4M3, 1 E5M2
    input  logic                       i_e5m2_inf,    // E5M2 overflow: 0 saturate, 1 infinity
    input  logic      [ L-1:0][  15:0] i_res,         // residual element per lane
    input  logic      [ L-1:0]         i_res_poison,
    // PWL table
    input  logic      [NE-1:0][KW-1:0] i_key,
    input  logic      [NE-1:0][  15:0] i_slope,
    input  logic      [NE-1:0][  15:0] i_offset,
    // row leaving (stage NST)
    output logic                       o_valid,
    output logic                       o_first,
    output logic                       o_last,
    output logic      [ L-1:0]         o_lane_mask,
    output logic      [ L-1:0]         o_comp_mask,
    output logic      [ L-1:0][  15:0] o_y,           // INT8 or FP8 output in [7:0]
    output logic      [ L-1:0]         o_poison,
    output logic                       o_busy
);

  typedef struct packed {
    logic         first;
    logic         last;
    logic [L-1:0] lane_mask;
    logic [L-1:0] comp_mask;
    logic [1:0]   act;
    logic         res_en;
    logic         fp_acc;
    logic         out_fmt;
    logic         out_fp8;
    logic         out_e5m2;
    logic         e5m2_inf;
    ch_param_t    param;
  } row_t;

  logic [NST:0] vld;
  logic [NST:1] vld_r;
  // Packed: the stage registers are flops, each stage loaded on its own valid; an unpacked
  // array here is inferred as one memory by synthesis (all its words read every cycle).
  row_t [NST:0] row;
  row_t [NST:1] row_r;

  assign vld[0]           = i_valid;
  assign vld[NST:1]       = vld_r;
  assign row[0].first     = i_first;
  assign row[0].last      = i_last;
  assign row[0].lane_mask = i_lane_mask;
  assign row[0].comp_mask = i_comp_mask;
  assign row[0].act       = i_act;
  assign row[0].res_en    = i_res_en;
  assign row[0].fp_acc    = i_fp_acc;
  assign row[0].out_fmt   = i_out_fmt;
  assign row[0].out_fp8   = i_out_fp8;
  assign row[0].out_e5m2  = i_out_e5m2;
  assign row[0].e5m2_inf  = i_e5m2_inf;
  assign row[0].param     = i_param;
  for (genvar k = 1; k <= NST; k++) begin : g_row
    assign row[k] = row_r[k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
    end else begin
      for (int unsigned k = 1; k <= NST; k++) begin
        vld_r[k] <= vld[k-1] && !i_flush;
      end
    end
  end

  // Row fields, loaded with the valid; synthesis removes the parameter fields no longer
  // needed past the stage that uses them.
  always_ff @(posedge i_clk) begin
    for (int unsigned k = 1; k <= NST; k++) begin
      if (vld[k-1]) begin
        row_r[k] <= row[k-1];
      end
    end
  end

  // BF16 and FP8 outputs: the record's clip bounds are BF16 (ch_param_bf16_t); a subnormal
  // bound reads as zero of its sign (numerics chapter, BF16 output path, FP8 output).
  function automatic logic [15:0] bf_flush(input logic [15:0] x);
    return (x[14:7] == 8'h00) ? {x[15], 15'h0000} : x;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // only the clip fields are read through this view
  ch_param_bf16_t        prm16;
  ch_param_bf16_t        prm15;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  bfb16;  // the bounds are BF16
  logic           [15:0] clip_lo16;
  logic           [15:0] clip_hi16;
  logic           [ 7:0] clip_lo8;  // f2f8(bf2f(bound)), for the row in stage 16
  logic           [ 7:0] clip_hi8;

  assign prm16     = ch_param_bf16_t'(row[16].param);
  assign prm15     = ch_param_bf16_t'(row[15].param);
  assign bfb16     = row[16].out_fmt || row[16].out_fp8;
  assign clip_lo16 = bfb16 ? bf_flush(prm16.clip_lo) : {8'h00, row[16].param.clip_lo};
  assign clip_hi16 = bfb16 ? bf_flush(prm16.clip_hi) : {8'h00, row[16].param.clip_hi};

  // The conversion registers load with the row register of stage 16.
  ri_fp_cvt_f2f8 #(
      .STAGES(1)
  ) u_clip_lo8 (
      .i_clk     (i_clk),
      .i_en      (vld[15] && row[15].out_fp8),
      .i_a       ({bf_flush(prm15.clip_lo), 16'h0000}),
      .i_e5m2    (row[15].out_e5m2),
      .i_e5m2_inf(row[15].e5m2_inf),
      .o_f8      (clip_lo8)
  );

  ri_fp_cvt_f2f8 #(
      .STAGES(1)
  ) u_clip_hi8 (
      .i_clk     (i_clk),
      .i_en      (vld[15] && row[15].out_fp8),
      .i_a       ({bf_flush(prm15.clip_hi), 16'h0000}),
      .i_e5m2    (row[15].out_e5m2),
      .i_e5m2_inf(row[15].e5m2_inf),
      .o_f8      (clip_hi8)
  );

  for (genvar p = 0; p < L; p++) begin : g_lane
    ri_vpp_lane u_lane (
        .i_clk      (i_clk),
        .i_vld      (vld[NST-1:0]),
        .i_acc      (i_acc[p]),
        .i_poison   (i_poison[p] || (i_res_en && i_res_poison[p])),
        .i_bias     (row[0].param.bias),
        .i_fp_acc   (row[0].fp_acc),
        .i_fp       (row[0].fp_acc || row[0].out_fmt == DT_BF16 || row[0].out_fp8),
        .i_res_en   (row[0].res_en && row[0].out_fmt == DT_INT8 && !row[0].out_fp8),
        .i_res      (i_res[p][7:0]),
        .i_res_zp   (row[0].param.res_zp),
        .i_fres     (i_res[p]),
        .i_fres_en  (row[6].res_en && (row[6].out_fmt == DT_BF16 || row[6].out_fp8)),
        .i_mult     (row[3].param.mult),
        .i_res_mult (row[1].param.res_mult),
        .i_res_shift(row[2].param.res_shift),
        .i_res_f8   (row[2].out_fp8),
        .i_res_e5m2 (row[2].out_e5m2),
        .i_shift    (row[6].param.shift),
        .i_bf8      (row[8].out_fmt == DT_BF16),
        .i_fq8      (row[8].fp_acc),
        .i_zp8      (row[8].param.out_zp),
        .i_f8_8     (row[8].out_fp8),
        .i_e5m2_8   (row[8].out_e5m2),
        .i_inf_8    (row[8].e5m2_inf),
        .i_key      (i_key),
        .i_slope    (i_slope),
        .i_offset   (i_offset),
        .i_f8_12    (row[12].out_fp8),
        .i_e5m2_12  (row[12].out_e5m2),
        .i_e5m2_15  (row[15].out_e5m2),
        .i_inf_15   (row[15].e5m2_inf),
        .i_bf16     (row[16].out_fmt == DT_BF16),
        .i_act      (row[16].act),
        .i_zp16     (row[16].param.out_zp),
        .i_clip_lo  (clip_lo16),
        .i_clip_hi  (clip_hi16),
        .i_f8_16    (row[16].out_fp8),
        .i_e5m2_16  (row[16].out_e5m2),
        .i_clip_lo8 (clip_lo8),
        .i_clip_hi8 (clip_hi8),
        .o_y        (o_y[p]),
        .o_poison   (o_poison[p])
    );
  end

  assign o_valid     = vld[NST];
  assign o_first     = row[NST].first;
  assign o_last      = row[NST].last;
  assign o_lane_mask = row[NST].lane_mask;
  assign o_comp_mask = row[NST].comp_mask;
  assign o_busy      = |vld_r;

`ifndef SYNTHESIS
  a_fp8_out_fmt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !(i_out_fp8 && i_out_fmt == DT_BF16))
  else $error("ri_vpp_pipe: FP8 output with the BF16 output format");
  a_comp_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> ((i_comp_mask & ~i_lane_mask) == '0))
  else $error("ri_vpp_pipe: completion flagged for a lane without a pixel");
`endif

endmodule
