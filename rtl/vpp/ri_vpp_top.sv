// ri_vpp_top: vector post-processor, NUM_LANES pipelined lanes. Per job, waits until its
// bank is full, drains the entries, reads the per-channel parameters (and, once per PWL
// command, the activation table) and the residual elements, and runs the output path of
// the numerics chapter (INT8 requantization or binary32 scaling to BF16 or FP8, residual
// add, ReLU, clipped ReLU or PWL), then writes the output tile through a transpose buffer in
// HWC layout, releases the bank and pulses o_job_done after the last accepted write.
// Sub-blocks: ri_vpp_ctrl (job sequencing, drain, row issue, credits), ri_vpp_param
// (parameters, table load), ri_vpp_tbl (table), ri_vpp_res (residual reader),
// ri_vpp_rdarb (read port), ri_vpp_addr (pixel addresses), ri_vpp_pipe with ri_vpp_lane
// (17-stage lane pipeline), ri_vpp_xpose (transpose buffer, write port); ri_fifo_inj.
// Throughput: one row of NUM_LANES outputs per cycle while the read and write ports keep
// up (Sensor-hub: one per two cycles, a record spanning two scratchpad words).
// o_poison_cnt is the number of poisoned 64-bit lanes of the write accepted in the
// previous cycle. i_flush abandons the job without releasing its bank. o_err reports
// parity errors of the parameter response FIFO, the residual word buffers, the pending
// output words, the PWL table and the drain buffer (FIFO IDs 16..20). Output and
// residual addresses follow the job's out_base (vpp_job_t). No combinational path from
// an input to an output.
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
    output err_evt_t                             o_err,
    // register fields (error injection), clock-gate test enable
    input  csr_t                                 i_csr,
    input  logic                                 i_test_en,
    output logic                                 o_inj_done
);

  // Read tags: the parameter reader's read kind, the residual reader's pixel, the pooling
  // reader's slot; the arbiter carries the widest.
  localparam int unsigned POOL_TAG_W = clog2(NBY) + 10;
  localparam int unsigned RPIX_W = (L > 1) ? $clog2(L) : 1;
  localparam int unsigned ARB_TAG_W = (POOL_TAG_W > RPIX_W) ? POOL_TAG_W : RPIX_W;

  // ------------------------------------------------------------ controller
  logic                                          prm_start;
  logic      [     SPM_AW-1:0]                   prm_base;
  logic      [            9:0]                   prm_nrec;
  logic                                          rec_valid;
  ch_param_t                                     rec;
  logic                                          rec_poison;
  logic                                          rec_pop;
  logic                                          prm_busy;
  logic                                          addr_start;
  logic                                          addr_done;
  logic      [          L-1:0][SPM_AW-1:0]       pix_addr;
  logic                                          row_valid;
  logic                                          row_first;
  logic                                          row_last;
  logic      [          L-1:0]                   row_lane_mask;
  logic      [          L-1:0]                   row_comp_mask;
  logic      [            1:0]                   row_act;
  ch_param_t                                     row_param;
  logic      [          L-1:0][      31:0]       row_acc;
  logic      [          L-1:0]                   row_poison;
  logic      [          L-1:0]                   credit_ret;
  logic                                          pipe_busy;
  logic                                          xp_busy;
  logic                                          ctrl_busy;
  logic                                          row_res_en;
  logic                                          prm_rsp_store;
  logic                                          res_rsp_store;
  logic                                          flip_prm;
  logic                                          flip_res;
  logic                                          tbl_store;
  logic                                          flip_tbl;
  logic                                          tbl_perr;
  logic                                          eb_store;
  logic                                          flip_eb_data;
  logic                                          flip_eb_ctrl;
  logic                                          eb_perr_data;
  logic                                          eb_perr_ctrl;
  logic                                          prm_perr;
  logic                                          res_perr;
  logic                                          pend_store;
  logic                                          flip_pend_data;
  logic                                          flip_pend_ctrl;
  logic                                          pend_perr_data;
  logic                                          pend_perr_ctrl;
  logic                                          tbl_load;
  logic                                          prm_first;
  logic      [     SPM_AW-1:0]                   tbl_base;
  logic                                          tbl_poison;
  logic                                          res_start;
  logic      [           10:0]                   res_nbytes;
  logic      [          L-1:0]                   res_avail;
  logic                                          res_busy;
  logic                                          res_rd_busy;
  logic      [          L-1:0][      15:0]       res_elem;
  logic      [          L-1:0]                   res_elem_poison;
  logic                                          prm_rd_valid;
  logic                                          prm_rd_ready;
  logic      [         WA-1:0]                   prm_rd_addr;
  logic                                          prm_rsp_mine;
  logic                                          prm_rd_busy;
  logic                                          res_rd_valid;
  logic                                          res_rd_ready;
  logic      [         WA-1:0]                   res_rd_addr;
  logic                                          res_rsp_mine;
  logic                                          res_port_ready;
  logic                                          pool_start;
  logic                                          pool_ent_valid;
  logic                                          pool_ent_ready;
  logic      [   ACC_ROWS-1:0][     L-1:0][31:0] pool_ent_data;
  logic      [   ACC_ROWS-1:0][     L-1:0]       pool_ent_poison;
  logic                                          pool_rd_valid;
  logic                                          pool_rd_ready;
  logic      [         WA-1:0]                   pool_rd_addr;
  logic      [ POOL_TAG_W-1:0]                   pool_rd_tag;
  logic                                          prm_rd_tag;
  logic      [     RPIX_W-1:0]                   res_rd_tag;
  logic                                          prm_acc;
  logic                                          res_port_acc;
  logic      [  ARB_TAG_W-1:0]                   acc_tag;
  logic                                          arb_busy;
  logic                                          is_pool_r;
  logic                                          pool_rsp_mine;
  logic                                          pool_idle;
  logic                                          tbl_wr;
  logic      [            7:0]                   tbl_wr_idx;
  logic      [         WB-1:0]                   tbl_wr_data;
  logic      [       NSUB-1:0]                   tbl_wr_poison;
  logic      [PWL_ENTRIES-1:0][      16:0]       tbl_key;
  logic      [PWL_ENTRIES-1:0][      15:0]       tbl_slope;
  logic      [PWL_ENTRIES-1:0][      15:0]       tbl_offset;

  ri_vpp_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_out_c          (i_layer.out_c),
      .i_param_base     (i_layer.param_base),
      .i_act            (i_layer.act),
      .i_res_en         (i_layer.residual_en),
      .i_esz2           (i_layer.out_fmt),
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
      .i_pool_max       (i_layer.is_pool && (i_layer.mode == POOL_MAX)),
      .o_pool_start     (pool_start),
      .i_pool_ent_valid (pool_ent_valid),
      .o_pool_ent_ready (pool_ent_ready),
      .i_pool_ent_data  (pool_ent_data),
      .i_pool_ent_poison(pool_ent_poison),
      .o_prm_start      (prm_start),
      .o_prm_base       (prm_base),
      .o_prm_nrec       (prm_nrec),
      .i_rec_valid      (rec_valid),
      .i_rec            (rec),
      .i_rec_poison     (rec_poison),
      .o_rec_pop        (rec_pop),
      .i_prm_busy       (prm_busy || arb_busy),
      .o_prm_first      (prm_first),
      .o_tbl_load       (tbl_load),
      .o_tbl_base       (tbl_base),
      .i_tbl_poison     (tbl_poison),
      .o_res_start      (res_start),
      .o_res_nbytes     (res_nbytes),
      .i_res_avail      (res_avail),
      .i_res_busy       (res_busy),
      .o_addr_start     (addr_start),
      .i_addr_done      (addr_done),
      .i_pix_addr       (pix_addr),
      .o_row_valid      (row_valid),
      .o_row_first      (row_first),
      .o_row_last       (row_last),
      .o_lane_mask      (row_lane_mask),
      .o_comp_mask      (row_comp_mask),
      .o_act            (row_act),
      .o_res_en         (row_res_en),
      .o_param          (row_param),
      .o_acc            (row_acc),
      .o_poison         (row_poison),
      .o_eb_store       (eb_store),
      .i_eb_flip_data   (flip_eb_data),
      .i_eb_flip_ctrl   (flip_eb_ctrl),
      .o_eb_perr_data   (eb_perr_data),
      .o_eb_perr_ctrl   (eb_perr_ctrl),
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
      .i_first        (prm_first),
      .i_base         (prm_base),
      .i_nrec         (prm_nrec),
      .i_tbl_load     (tbl_load),
      .i_tbl_base     (tbl_base),
      .o_rd_valid     (prm_rd_valid),
      .i_rd_ready     (prm_rd_ready),
      .o_rd_addr      (prm_rd_addr),
      .o_rd_tag       (prm_rd_tag),
      .i_acc          (prm_acc),
      .i_acc_tag      (acc_tag[0]),
      .i_rd_rsp_data  (i_rd_rsp_data),
      .i_rd_rsp_poison(i_rd_rsp_poison),
      .o_rsp_mine     (prm_rsp_mine),
      .o_rsp_store    (prm_rsp_store),
      .i_rsp_flip     (flip_prm),
      .o_tbl_wr       (tbl_wr),
      .o_tbl_wr_idx   (tbl_wr_idx),
      .o_tbl_wr_data  (tbl_wr_data),
      .o_tbl_wr_poison(tbl_wr_poison),
      .o_rec_valid    (rec_valid),
      .o_rec          (rec),
      .o_rec_poison   (rec_poison),
      .o_perr         (prm_perr),
      .i_rec_pop      (rec_pop),
      .o_busy         (prm_busy),
      .o_rd_busy      (prm_rd_busy)
  );

  // ------------------------------------------------------------ PWL table
  // An FP8 output takes the BF16 table entries (formats chapter, FP8 layers).
  ri_vpp_tbl #(
      .CFG(CFG)
  ) u_tbl (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (prm_start && tbl_load),
      .i_bf16     (i_layer.out_fmt || i_layer.out_fp8),
      .i_wr       (tbl_wr),
      .i_wr_idx   (tbl_wr_idx),
      .i_wr_data  (tbl_wr_data),
      .i_wr_poison(tbl_wr_poison),
      .o_store    (tbl_store),
      .i_flip     (flip_tbl),
      .i_use      (row_valid && (act_e'(row_act) == ACT_PWL)),
      .o_perr     (tbl_perr),
      .o_key      (tbl_key),
      .o_slope    (tbl_slope),
      .o_offset   (tbl_offset),
      .o_poison   (tbl_poison)
  );

  // ------------------------------------------------------------ residual reader
  // Residual element addresses: the output addresses moved by res_base - out_base, with
  // the job's out_base (res_base is absolute). Registered at the job's acceptance; the
  // residual reader starts only after the pixel addresses are done, and both are held
  // until the next job is accepted.
  logic [SPM_AW-1:0]             res_delta_r;
  logic [     L-1:0][SPM_AW-1:0] res_addr;

  always_ff @(posedge i_clk) begin
    if (addr_start) begin
      res_delta_r <= i_layer.res_base - i_job.out_base;
    end
  end
  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      res_addr[p] = pix_addr[p] + res_delta_r;
    end
  end

  ri_vpp_res #(
      .CFG(CFG)
  ) u_res (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_start        (res_start),
      .i_en           (i_layer.residual_en),
      .i_esz2         (i_layer.out_fmt),
      .i_nbytes       (res_nbytes),
      .i_lane_mask    (row_lane_mask),
      .i_res_addr     (res_addr),
      .o_rd_valid     (res_rd_valid),
      .i_rd_ready     (res_rd_ready),
      .o_rd_addr      (res_rd_addr),
      .o_rd_tag       (res_rd_tag),
      .i_acc          (res_port_acc && !is_pool_r),
      .i_acc_tag      (acc_tag[RPIX_W-1:0]),
      .i_rd_rsp_data  (i_rd_rsp_data),
      .i_rd_rsp_poison(i_rd_rsp_poison),
      .o_rsp_mine     (res_rsp_mine),
      .o_rsp_store    (res_rsp_store),
      .i_rsp_flip     (flip_res),
      .i_test_en      (i_test_en),
      .o_avail        (res_avail),
      .o_elem         (res_elem),
      .o_elem_poison  (res_elem_poison),
      .o_perr         (res_perr),
      .i_pop          (row_valid),
      .i_row_last     (row_last),
      .o_busy         (res_busy),
      .o_rd_busy      (res_rd_busy)
  );

  // ------------------------------------------------------------ read port arbiter
  // Which reader holds the second slot of the read port: registered from the layer, so
  // no input reaches o_rd_valid or o_rd_addr. The layer is loaded at least one cycle
  // before the first job of its command, and a reader offers reads only after its job
  // was accepted (asserted).

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      is_pool_r <= 1'b0;
    end else begin
      is_pool_r <= i_layer.is_pool;
    end
  end

  ri_vpp_rdarb #(
      .CFG  (CFG),
      .TAG_W(ARB_TAG_W)
  ) u_rdarb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_prm_valid(prm_rd_valid),
      .o_prm_ready(prm_rd_ready),
      .i_prm_addr (prm_rd_addr),
      .i_prm_tag  (ARB_TAG_W'(prm_rd_tag)),
      .i_res_valid(is_pool_r ? pool_rd_valid : res_rd_valid),
      .o_res_ready(res_port_ready),
      .i_res_addr (is_pool_r ? pool_rd_addr : res_rd_addr),
      .i_res_tag  (is_pool_r ? ARB_TAG_W'(pool_rd_tag) : ARB_TAG_W'(res_rd_tag)),
      .o_rd_valid (o_rd_valid),
      .i_rd_ready (i_rd_ready),
      .o_rd_addr  (o_rd_addr),
      .o_prm_acc  (prm_acc),
      .o_res_acc  (res_port_acc),
      .o_acc_tag  (acc_tag),
      .o_busy     (arb_busy)
  );

  // A pool command has no residual: its pooling reader takes the residual reader's slot of
  // the read port.
  assign res_rd_ready  = res_port_ready && !is_pool_r;
  assign pool_rd_ready = res_port_ready && is_pool_r;

  // ------------------------------------------------------------ pooling reader
  ri_vpp_pool #(
      .CFG(CFG)
  ) u_pool (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_layer        (i_layer),
      .i_start        (pool_start),
      .i_job          (i_job),
      .o_ent_valid    (pool_ent_valid),
      .i_ent_ready    (pool_ent_ready),
      .o_ent_data     (pool_ent_data),
      .o_ent_poison   (pool_ent_poison),
      .o_rd_valid     (pool_rd_valid),
      .i_rd_ready     (pool_rd_ready),
      .o_rd_addr      (pool_rd_addr),
      .o_rd_tag       (pool_rd_tag),
      .i_acc          (res_port_acc && is_pool_r),
      .i_acc_tag      (acc_tag[POOL_TAG_W-1:0]),
      .i_rd_rsp_data  (i_rd_rsp_data),
      .i_rd_rsp_poison(i_rd_rsp_poison),
      .o_rsp_mine     (pool_rsp_mine),
      .o_idle         (pool_idle)
  );

  // ------------------------------------------------------------ pixel addresses
  ri_vpp_addr #(
      .CFG(CFG)
  ) u_addr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_start    (addr_start),
      .i_out_base (i_job.out_base),
      .i_out_w    (i_layer.out_w),
      .i_row_pitch(i_layer.out_row_pitch),
      .i_pix_pitch(i_layer.out_pix_pitch),
      .i_oy0      (i_job.oy0),
      .i_ox0      (i_job.ox0),
      .i_ch0      (i_layer.out_fmt ? SPM_AW'({i_job.ch0, 1'b0}) : SPM_AW'(i_job.ch0)),
      .o_done     (addr_done),
      .o_pix_addr (pix_addr)
  );

  // ------------------------------------------------------------ lane pipeline
  logic               p_valid;
  logic               p_first;
  logic               p_last;
  logic [L-1:0]       p_lane_mask;
  logic [L-1:0]       p_comp_mask;
  logic [L-1:0][15:0] p_y;
  logic [L-1:0]       p_poison;

  ri_vpp_pipe #(
      .CFG(CFG)
  ) u_pipe (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_valid     (row_valid),
      .i_first     (row_first),
      .i_last      (row_last),
      .i_lane_mask (row_lane_mask),
      .i_comp_mask (row_comp_mask),
      .i_act       (row_act),
      .i_res_en    (row_res_en),
      .i_param     (row_param),
      .i_acc       (row_acc),
      .i_poison    (row_poison),
      .i_fp_acc    (i_layer.fp_acc),
      .i_out_fmt   (i_layer.out_fmt),
      .i_out_fp8   (i_layer.out_fp8),
      .i_out_e5m2  (i_layer.out_e5m2),
      .i_e5m2_inf  (i_layer.e5m2_inf),
      .i_res       (res_elem),
      .i_res_poison(res_elem_poison),
      .i_key       (tbl_key),
      .i_slope     (tbl_slope),
      .i_offset    (tbl_offset),
      .o_valid     (p_valid),
      .o_first     (p_first),
      .o_last      (p_last),
      .o_lane_mask (p_lane_mask),
      .o_comp_mask (p_comp_mask),
      .o_y         (p_y),
      .o_poison    (p_poison),
      .o_busy      (pipe_busy)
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
      .i_esz2      (i_layer.out_fmt),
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
      .o_pend_store(pend_store),
      .i_flip_data (flip_pend_data),
      .i_flip_ctrl (flip_pend_ctrl),
      .o_perr_data (pend_perr_data),
      .o_perr_ctrl (pend_perr_ctrl),
      .i_test_en   (i_test_en),
      .o_busy      (xp_busy)
  );

  assign o_idle = !(ctrl_busy || prm_busy || prm_rd_busy || res_busy || res_rd_busy || !pool_idle
                  || arb_busy || pipe_busy || xp_busy);

  // ------------------------------------------------------------ parity injection, reports
  // FIFOs of the injection cell, IDs FID_VPP_PRM .. FID_VPP_DRAIN in order: the parameter
  // response FIFO, the residual word buffers and the PWL table have a data field only
  // (both strobes driven, both flips ORed, so either field bit reaches them); the pending
  // output words and the drain buffer write both fields with one store.
  localparam int unsigned INJ_N = 5;
  localparam int unsigned INJ_PRM = 0;
  localparam int unsigned INJ_RES = 1;
  localparam int unsigned INJ_PEND = 2;
  localparam int unsigned INJ_PWL = 3;
  localparam int unsigned INJ_DRAIN = 4;

  logic [INJ_N-1:0] inj_wr;
  logic [INJ_N-1:0] inj_flip_data;
  logic [INJ_N-1:0] inj_flip_ctrl;

  always_comb begin
    inj_wr            = '0;
    inj_wr[INJ_PRM]   = prm_rsp_store;
    inj_wr[INJ_RES]   = res_rsp_store;
    inj_wr[INJ_PEND]  = pend_store;
    inj_wr[INJ_PWL]   = tbl_store;
    inj_wr[INJ_DRAIN] = eb_store;
  end

  ri_fifo_inj #(
      .N   (INJ_N),
      .BASE(FID_VPP_PRM)
  ) u_inj (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_csr      (i_csr),
      .i_wr_data  (inj_wr),
      .i_wr_ctrl  (inj_wr),
      .o_flip_data(inj_flip_data),
      .o_flip_ctrl(inj_flip_ctrl),
      .o_inj_done (o_inj_done)
  );

  assign flip_prm       = inj_flip_data[INJ_PRM] || inj_flip_ctrl[INJ_PRM];
  assign flip_res       = inj_flip_data[INJ_RES] || inj_flip_ctrl[INJ_RES];
  assign flip_pend_data = inj_flip_data[INJ_PEND];
  assign flip_pend_ctrl = inj_flip_ctrl[INJ_PEND];
  assign flip_tbl       = inj_flip_data[INJ_PWL] || inj_flip_ctrl[INJ_PWL];
  assign flip_eb_data   = inj_flip_data[INJ_DRAIN];
  assign flip_eb_ctrl   = inj_flip_ctrl[INJ_DRAIN];

  // A data-field or control-field parity error detected in a cycle gives one registered
  // report the cycle after (the control class when both occur); addr and info are zero.
  err_evt_t err_r;
  logic     perr_data;
  logic     perr_ctrl;

  assign perr_data = prm_perr || res_perr || pend_perr_data || tbl_perr || eb_perr_data;
  assign perr_ctrl = pend_perr_ctrl || eb_perr_ctrl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= fifo_par_report(perr_ctrl, perr_data, SRC_VPP);
    end
  end
  assign o_err = err_r;

  // The injection cell numbers its FIFOs from FID_VPP_PRM on.
  if (32'(FID_VPP_RES) != 32'(FID_VPP_PRM) + INJ_RES
      || 32'(FID_VPP_PEND) != 32'(FID_VPP_PRM) + INJ_PEND
      || 32'(FID_VPP_PWL) != 32'(FID_VPP_PRM) + INJ_PWL
      || 32'(FID_VPP_DRAIN) != 32'(FID_VPP_PRM) + INJ_DRAIN) begin : g_bad_ids
    $error("ri_vpp_top: post-processor FIFO IDs must be consecutive from FID_VPP_PRM");
  end

`ifndef SYNTHESIS
  a_bf16_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_job_valid && i_layer.out_fmt == DT_BF16) |-> (i_job.out_base[0] == 1'b0
      && i_layer.out_pix_pitch[0] == 1'b0 && i_layer.out_row_pitch[0] == 1'b0
      && (!i_layer.residual_en || i_layer.res_base[0] == 1'b0)))
  else $error("ri_vpp_top: BF16 output or residual tensor not two-byte aligned");
  a_pool_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_job_valid || res_rd_valid || pool_rd_valid) |-> (is_pool_r == i_layer.is_pool))
  else $error("ri_vpp_top: layer changed within a cycle of a job or a read");
  a_pool_no_fp8 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_job_valid && i_layer.is_pool) |-> !(i_layer.fp8 || i_layer.out_fp8))
  else $error("ri_vpp_top: FP8 fields set in a pool command");
  a_pool_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid |-> (i_job.pool == i_layer.is_pool))
  else $error("ri_vpp_top: pool job of a compute command or compute job of a pool command");
  a_rsp_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_rsp_valid == (prm_rsp_mine || res_rsp_mine || pool_rsp_mine)
      && ($countones(
      {prm_rsp_mine, res_rsp_mine, pool_rsp_mine}
  ) <= 1))
  else $error("ri_vpp_top: read response not SPM_RD_LAT cycles after exactly one read");
`endif

endmodule
