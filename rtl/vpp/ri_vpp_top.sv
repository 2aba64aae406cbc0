// ri_vpp_top: vector post-processor, NUM_LANES pipelined lanes. Per job, waits until its
// bank is full, drains the entries, reads the per-channel parameters, adds bias,
// requantizes (32-bit multiplier, rounding shift, zero point, saturation), applies the
// activation, and writes the output tile through a transpose buffer in HWC layout, then
// releases the bank and pulses o_job_done once every output write is issued.
// Sub-blocks: ri_vpp_ctrl (job sequencing, drain, row issue, credits), ri_vpp_param
// (parameter prefetch), ri_vpp_addr (pixel addresses), ri_vpp_pipe with ri_vpp_lane
// (8-stage requantization pipeline), ri_vpp_xpose (transpose buffer, write port).
// Throughput: one row of NUM_LANES outputs per cycle (Sensor-hub: one per two cycles, a
// record spanning two scratchpad words). o_job_done follows the last accepted write;
// o_poison_cnt is the number of poisoned 64-bit lanes in the write accepted this cycle.
// i_flush abandons the job without releasing its bank (the accumulator's own flush
// returns both banks to the allocated state). o_err reports nothing this release.
module ri_vpp_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned L    = CFG.NUM_LANES,
    localparam int unsigned EW   = acc_entry_w(CFG),
    localparam int unsigned WB   = CFG.WORD_BITS,
    localparam int unsigned NBY  = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA   = spm_waddr_w(CFG)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the output and parameter fields are used here
    input  layer_t                               i_layer,
    /* verilator lint_on UNUSEDSIGNAL */
    // jobs
    input  logic                                 i_job_valid,
    output logic                                 o_job_ready,
    input  vpp_job_t                             i_job,
    output logic                                 o_job_done,
    // accumulator banks
    input  logic     [         1:0]              i_bank_full,
    output logic                                 o_bank_release,
    output logic                                 o_bank_release_id,
    output logic                                 o_drain_valid,
    output logic                                 o_drain_bank,
    output logic     [      EW-1:0]              o_drain_entry,
    input  logic                                 i_drain_valid,
    input  logic     [ACC_ROWS-1:0][L-1:0][31:0] i_drain_data,
    input  logic     [ACC_ROWS-1:0][L-1:0]       i_drain_poison,
    // scratchpad read port (parameters, residual)
    output logic                                 o_rd_valid,
    input  logic                                 i_rd_ready,
    output logic     [      WA-1:0]              o_rd_addr,
    input  logic                                 i_rd_rsp_valid,
    input  logic     [      WB-1:0]              i_rd_rsp_data,
    input  logic     [    NSUB-1:0]              i_rd_rsp_poison,
    // scratchpad write port (outputs)
    output logic                                 o_wr_valid,
    input  logic                                 i_wr_ready,
    output logic     [      WA-1:0]              o_wr_addr,
    output logic     [      WB-1:0]              o_wr_data,
    output logic     [     NBY-1:0]              o_wr_strb,
    output logic     [    NSUB-1:0]              o_wr_poison,
    // statistics and control
    output logic     [         7:0]              o_poison_cnt,
    input  logic                                 i_flush,
    output logic                                 o_idle,
    output err_evt_t                             o_err
);

  // ------------------------------------------------------------ controller
  logic                               prm_start;
  logic      [SPM_AW-1:0]             prm_base;
  logic      [       9:0]             prm_nrec;
  logic                               rec_valid;
  ch_param_t                          rec;
  logic                               rec_poison;
  logic                               rec_pop;
  logic                               prm_busy;
  logic                               addr_start;
  logic                               addr_done;
  logic      [     L-1:0][SPM_AW-1:0] pix_addr;
  logic                               row_valid;
  logic                               row_first;
  logic                               row_last;
  logic      [     L-1:0]             row_lane_mask;
  logic      [     L-1:0]             row_comp_mask;
  logic      [       1:0]             row_act;
  ch_param_t                          row_param;
  logic      [     L-1:0][      31:0] row_acc;
  logic      [     L-1:0]             row_poison;
  logic      [     L-1:0]             credit_ret;
  logic                               pipe_busy;
  logic                               xp_busy;
  logic                               ctrl_busy;

  ri_vpp_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_out_c          (i_layer.out_c),
      .i_param_base     (i_layer.param_base),
      .i_act            (i_layer.act),
      .i_job_valid      (i_job_valid),
      .o_job_ready      (o_job_ready),
      .i_job            (i_job),
      .o_job_done       (o_job_done),
      .i_bank_full      (i_bank_full),
      .o_bank_release   (o_bank_release),
      .o_bank_release_id(o_bank_release_id),
      .o_drain_valid    (o_drain_valid),
      .o_drain_bank     (o_drain_bank),
      .o_drain_entry    (o_drain_entry),
      .i_drain_valid    (i_drain_valid),
      .i_drain_data     (i_drain_data),
      .i_drain_poison   (i_drain_poison),
      .o_prm_start      (prm_start),
      .o_prm_base       (prm_base),
      .o_prm_nrec       (prm_nrec),
      .i_rec_valid      (rec_valid),
      .i_rec            (rec),
      .i_rec_poison     (rec_poison),
      .o_rec_pop        (rec_pop),
      .i_prm_busy       (prm_busy),
      .o_addr_start     (addr_start),
      .i_addr_done      (addr_done),
      .i_pix_addr       (pix_addr),
      .o_row_valid      (row_valid),
      .o_row_first      (row_first),
      .o_row_last       (row_last),
      .o_lane_mask      (row_lane_mask),
      .o_comp_mask      (row_comp_mask),
      .o_act            (row_act),
      .o_param          (row_param),
      .o_acc            (row_acc),
      .o_poison         (row_poison),
      .i_credit_ret     (credit_ret),
      .i_be_busy        (pipe_busy || xp_busy),
      .o_busy           (ctrl_busy)
  );

  // ------------------------------------------------------------ parameter prefetch
  ri_vpp_param #(
      .CFG(CFG)
  ) u_param (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_start        (prm_start),
      .i_base         (prm_base),
      .i_nrec         (prm_nrec),
      .o_rd_valid     (o_rd_valid),
      .i_rd_ready     (i_rd_ready),
      .o_rd_addr      (o_rd_addr),
      .i_rd_rsp_valid (i_rd_rsp_valid),
      .i_rd_rsp_data  (i_rd_rsp_data),
      .i_rd_rsp_poison(i_rd_rsp_poison),
      .o_rec_valid    (rec_valid),
      .o_rec          (rec),
      .o_rec_poison   (rec_poison),
      .i_rec_pop      (rec_pop),
      .o_busy         (prm_busy)
  );

  // ------------------------------------------------------------ pixel addresses
  ri_vpp_addr #(
      .CFG(CFG)
  ) u_addr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_start    (addr_start),
      .i_out_base (i_layer.out_base),
      .i_out_w    (i_layer.out_w),
      .i_row_pitch(i_layer.out_row_pitch),
      .i_pix_pitch(i_layer.out_pix_pitch),
      .i_oy0      (i_job.oy0),
      .i_ox0      (i_job.ox0),
      .i_ch0      (i_job.ch0),
      .o_done     (addr_done),
      .o_pix_addr (pix_addr)
  );

  // ------------------------------------------------------------ lane pipeline
  logic              p_valid;
  logic              p_first;
  logic              p_last;
  logic [L-1:0]      p_lane_mask;
  logic [L-1:0]      p_comp_mask;
  logic [L-1:0][7:0] p_y;
  logic [L-1:0]      p_poison;

  ri_vpp_pipe #(
      .CFG(CFG)
  ) u_pipe (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_valid    (row_valid),
      .i_first    (row_first),
      .i_last     (row_last),
      .i_lane_mask(row_lane_mask),
      .i_comp_mask(row_comp_mask),
      .i_act      (row_act),
      .i_param    (row_param),
      .i_acc      (row_acc),
      .i_poison   (row_poison),
      .o_valid    (p_valid),
      .o_first    (p_first),
      .o_last     (p_last),
      .o_lane_mask(p_lane_mask),
      .o_comp_mask(p_comp_mask),
      .o_y        (p_y),
      .o_poison   (p_poison),
      .o_busy     (pipe_busy)
  );

  // ------------------------------------------------------------ transpose buffer
  ri_vpp_xpose #(
      .CFG(CFG)
  ) u_xpose (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_pix_addr  (pix_addr),
      .i_valid     (p_valid),
      .i_first     (p_first),
      .i_last      (p_last),
      .i_lane_mask (p_lane_mask),
      .i_comp_mask (p_comp_mask),
      .i_y         (p_y),
      .i_poison    (p_poison),
      .o_credit_ret(credit_ret),
      .o_wr_valid  (o_wr_valid),
      .i_wr_ready  (i_wr_ready),
      .o_wr_addr   (o_wr_addr),
      .o_wr_data   (o_wr_data),
      .o_wr_strb   (o_wr_strb),
      .o_wr_poison (o_wr_poison),
      .o_poison_cnt(o_poison_cnt),
      .o_busy      (xp_busy)
  );

  assign o_idle = !(ctrl_busy || prm_busy || pipe_busy || xp_busy);
  // No error source of its own this release: poisoned inputs become poisoned outputs.
  assign o_err  = '0;

`ifndef SYNTHESIS
  a_layer_int8 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid |-> (i_layer.dtype == DT_INT8 && i_layer.out_fmt == DT_INT8
                     && !i_layer.residual_en))
  else $error("ri_vpp_top: BF16 or residual job; not built in this release");
`endif

endmodule
