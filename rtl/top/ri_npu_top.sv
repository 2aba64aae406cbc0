// ri_npu_top: Rialto-NPU top level. Instances every unit and connects them by name:
// command processor, DMA engine with AXI manager, scratchpad, weight stream decoder,
// bitmap scheduler, activation window, MAC array, accumulator buffer, post-processor and
// RAS/register file. Two clock domains: core (i_clk) and APB (i_pclk), crossing only
// inside ri_ras_top through common cells. Resets are synchronized per domain here.
// CONFIG selects a configuration of ri_cfg_pkg (0 Vision-inference, 1 Sensor-hub).
module ri_npu_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  int unsigned CONFIG = CONFIG_VISION,
    localparam cfg_t        CFG    = cfg_select(CONFIG),
    localparam int unsigned WB     = CFG.WORD_BITS,
    localparam int unsigned NBY    = WB / 8,
    localparam int unsigned NSUB   = WB / SUB_BITS
) (
    // core clock, reset and test
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_test_en,
    // APB4 subordinate, own clock and reset
    input  logic                i_pclk,
    input  logic                i_presetn,
    input  logic                i_psel,
    input  logic                i_penable,
    input  logic                i_pwrite,
    input  logic [        11:0] i_paddr,
    input  logic [        31:0] i_pwdata,
    input  logic [         3:0] i_pstrb,
    input  logic [         2:0] i_pprot,
    output logic [        31:0] o_prdata,
    output logic                o_pready,
    output logic                o_pslverr,
    // AXI4 manager (core clock) with AXI5 poison
    output logic                o_axi_awvalid,
    input  logic                i_axi_awready,
    output logic [ AXI_IDW-1:0] o_axi_awid,
    output logic [  AXI_AW-1:0] o_axi_awaddr,
    output logic [AXI_LENW-1:0] o_axi_awlen,
    output logic [         2:0] o_axi_awsize,
    output logic [         1:0] o_axi_awburst,
    output logic [         3:0] o_axi_awcache,
    output logic [         2:0] o_axi_awprot,
    output logic                o_axi_wvalid,
    input  logic                i_axi_wready,
    output logic [      WB-1:0] o_axi_wdata,
    output logic [     NBY-1:0] o_axi_wstrb,
    output logic                o_axi_wlast,
    output logic [    NSUB-1:0] o_axi_wpoison,
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,
    input  logic [ AXI_IDW-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,
    output logic                o_axi_arvalid,
    input  logic                i_axi_arready,
    output logic [ AXI_IDW-1:0] o_axi_arid,
    output logic [  AXI_AW-1:0] o_axi_araddr,
    output logic [AXI_LENW-1:0] o_axi_arlen,
    output logic [         2:0] o_axi_arsize,
    output logic [         1:0] o_axi_arburst,
    output logic [         3:0] o_axi_arcache,
    output logic [         2:0] o_axi_arprot,
    input  logic                i_axi_rvalid,
    output logic                o_axi_rready,
    input  logic [ AXI_IDW-1:0] i_axi_rid,
    input  logic [      WB-1:0] i_axi_rdata,
    input  logic [         1:0] i_axi_rresp,
    input  logic                i_axi_rlast,
    input  logic [    NSUB-1:0] i_axi_rpoison,
    // level interrupts (core clock)
    output logic                o_irq_done,
    output logic                o_irq_ce,
    output logic                o_irq_fatal
);

  localparam int unsigned S = CFG.NUM_SLOTS;
  localparam int unsigned L = CFG.NUM_LANES;
  localparam int unsigned KW = kcol_w(CFG);
  localparam int unsigned TPC = CFG.WSD_TPC;
  localparam int unsigned WA = spm_waddr_w(CFG);
  localparam int unsigned EW = acc_entry_w(CFG);
  localparam int unsigned P = SPM_PORTS;

  // ------------------------------------------------------------ resets
  logic rst_core_n;
  logic rst_apb_n;

  ri_reset_sync u_rst_core (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .o_rst_n  (rst_core_n)
  );

  ri_reset_sync u_rst_apb (
      .i_clk    (i_pclk),
      .i_rst_n  (i_presetn),
      .i_test_en(i_test_en),
      .o_rst_n  (rst_apb_n)
  );

  // ------------------------------------------------------------ nets
  csr_t                                      csr;
  csr_pulse_t                                csr_pulse;
  cp_sts_t                                   cp_sts;
  cp_evt_t                                   cp_evt;
  err_evt_t   [  ERR_IN-1:0]                 unit_err;
  logic                                      dma_hung;

  // scratchpad requester ports
  logic       [       P-1:0]                 spm_req_valid;
  logic       [       P-1:0]                 spm_req_ready;
  logic       [       P-1:0]                 spm_req_we;
  logic       [       P-1:0][  WA-1:0]       spm_req_addr;
  logic       [       P-1:0][  WB-1:0]       spm_req_wdata;
  logic       [       P-1:0][ NBY-1:0]       spm_req_wstrb;
  logic       [       P-1:0][NSUB-1:0]       spm_req_wpoison;
  logic       [       P-1:0]                 spm_rsp_valid;
  logic       [       P-1:0][  WB-1:0]       spm_rsp_rdata;
  logic       [       P-1:0][NSUB-1:0]       spm_rsp_poison;
  logic                                      spm_ce;
  logic       [       P-1:0]                 spm_wr_pend;

  // command processor <-> DMA / AXI manager
  logic                                      fetch_ar_valid;
  logic                                      fetch_ar_ready;
  logic       [  AXI_AW-1:0]                 fetch_ar_addr;
  logic       [AXI_LENW-1:0]                 fetch_ar_len;
  logic                                      fetch_r_valid;
  logic                                      fetch_r_ready;
  logic       [      WB-1:0]                 fetch_r_data;
  logic       [    NSUB-1:0]                 fetch_r_poison;
  logic       [         1:0]                 fetch_r_resp;
  logic                                      fetch_r_last;
  logic                                      cpl_aw_valid;
  logic                                      cpl_aw_ready;
  logic       [  AXI_AW-1:0]                 cpl_aw_addr;
  logic       [AXI_LENW-1:0]                 cpl_aw_len;
  logic                                      cpl_w_valid;
  logic                                      cpl_w_ready;
  logic       [      WB-1:0]                 cpl_w_data;
  logic       [     NBY-1:0]                 cpl_w_strb;
  logic                                      cpl_w_last;
  logic                                      cpl_b_valid;
  logic                                      cpl_b_ready;
  logic       [         1:0]                 cpl_b_resp;
  logic                                      ld_task_valid;
  logic                                      ld_task_ready;
  dma_task_t                                 ld_task;
  logic                                      ld_done;
  dma_done_t                                 ld_result;
  logic                                      st_task_valid;
  logic                                      st_task_ready;
  dma_task_t                                 st_task;
  logic                                      st_done;
  dma_done_t                                 st_result;
  logic                                      dma_abort;
  logic                                      dma_idle;

  // command processor -> compute units
  layer_t                                    layer;
  layer_t                                    vpp_layer;
  logic                                      acc_upd_idle;
  logic                                      acc_err_drain;
  logic                                      acc_err_hold;  // accumulator report queue full
  logic                                      layer_valid;
  logic                                      wsd_pre_valid;  // next command announced
  layer_t                                    wsd_pre_layer;  // its layer (decoder preload)
  logic                                      fill_valid;
  logic                                      fill_ready;
  win_fill_t                                 fill;
  logic                                      wjob_valid;
  logic                                      wjob_ready;
  wsd_job_t                                  wjob;
  logic                                      vjob_valid;
  logic                                      vjob_ready;
  vpp_job_t                                  vjob;
  logic                                      vpp_done;
  logic                                      flush;
  logic                                      wsd_idle;
  logic                                      bsch_idle;
  logic                                      awin_idle;
  logic                                      acc_idle;
  logic                                      vpp_idle;
  logic       [         7:0]                 nz_slots;
  logic       [         7:0]                 vpp_poison;

  // weight stream decoder -> bitmap scheduler
  logic       [     TPC-1:0]                 tile_valid;
  tile_t      [     TPC-1:0]                 tile;
  logic                                      tile_ready;
  logic                                      wsc_valid;  // INT4 scale records
  wsc_t                                      wsc;
  logic                                      wsc_ready;

  // bitmap scheduler -> window, MAC array, accumulator
  logic       [         1:0]                 win_full;
  logic                                      sel_valid;
  grp_t                                      sel_grp;
  logic       [       S-1:0][  KW-1:0]       sel_kcol;
  logic                                      mac_valid;
  logic                                      mac_dtype;
  logic       [       S-1:0]                 mac_slot_valid;
  logic       [       S-1:0][    15:0]       mac_wt;
  logic       [       S-1:0]                 mac_wpoison;
  logic                                      accg_valid;
  grp_t                                      accg_grp;
  logic       [       S-1:0]                 accg_slot_valid;
  logic       [       S-1:0][     1:0]       accg_row;
  logic                                      act_valid;
  logic       [       S-1:0][   L-1:0][ 7:0] act;
  logic       [       S-1:0][   L-1:0]       act_poison;
  logic                                      prod_valid;
  logic       [       S-1:0][   L-1:0][31:0] prod;
  logic       [       S-1:0][   L-1:0]       prod_poison;

  // accumulator <-> post-processor
  logic       [         1:0]                 bank_full;
  logic                                      bank_release;
  logic                                      bank_release_id;
  logic                                      drain_req_valid;
  logic                                      drain_req_bank;
  logic       [      EW-1:0]                 drain_req_entry;
  logic                                      drain_rsp_valid;
  logic       [ACC_ROWS-1:0][   L-1:0][31:0] drain_rsp_data;
  logic       [ACC_ROWS-1:0][   L-1:0]       drain_rsp_poison;
  logic                                      acc_ce;
  logic       [  ERR_IN-1:0]                 unit_inj_done;
  logic       [  ERR_IN-1:0]                 err_lost;

  // Read-only scratchpad requesters drive no write fields.
  assign spm_req_we[SPM_P_DMA_RD]      = 1'b0;
  assign spm_req_wdata[SPM_P_DMA_RD]   = '0;
  assign spm_req_wstrb[SPM_P_DMA_RD]   = '0;
  assign spm_req_wpoison[SPM_P_DMA_RD] = '0;
  assign spm_req_we[SPM_P_WMETA]       = 1'b0;
  assign spm_req_wdata[SPM_P_WMETA]    = '0;
  assign spm_req_wstrb[SPM_P_WMETA]    = '0;
  assign spm_req_wpoison[SPM_P_WMETA]  = '0;
  assign spm_req_we[SPM_P_WVAL0]       = 1'b0;
  assign spm_req_wdata[SPM_P_WVAL0]    = '0;
  assign spm_req_wstrb[SPM_P_WVAL0]    = '0;
  assign spm_req_wpoison[SPM_P_WVAL0]  = '0;
  assign spm_req_we[SPM_P_WVAL1]       = 1'b0;
  assign spm_req_wdata[SPM_P_WVAL1]    = '0;
  assign spm_req_wstrb[SPM_P_WVAL1]    = '0;
  assign spm_req_wpoison[SPM_P_WVAL1]  = '0;
  assign spm_req_we[SPM_P_WIN]         = 1'b0;
  assign spm_req_wdata[SPM_P_WIN]      = '0;
  assign spm_req_wstrb[SPM_P_WIN]      = '0;
  assign spm_req_wpoison[SPM_P_WIN]    = '0;
  assign spm_req_we[SPM_P_VPP_RD]      = 1'b0;
  assign spm_req_wdata[SPM_P_VPP_RD]   = '0;
  assign spm_req_wstrb[SPM_P_VPP_RD]   = '0;
  assign spm_req_wpoison[SPM_P_VPP_RD] = '0;
  // Write-only requesters.
  assign spm_req_we[SPM_P_DMA_WR]      = 1'b1;
  assign spm_req_we[SPM_P_VPP_WR]      = 1'b1;

  // The command processor reports its injections through cp_evt_t; only the DMA engine
  // can drop an error report (the other units queue or merge theirs: errors chapter).
  assign unit_inj_done[ERRI_CP]        = 1'b0;
  assign err_lost[ERRI_WSD]            = 1'b0;
  assign err_lost[ERRI_SPM]            = 1'b0;
  assign err_lost[ERRI_ACC]            = 1'b0;
  assign err_lost[ERRI_VPP]            = 1'b0;
  assign err_lost[ERRI_AWIN]           = 1'b0;
  assign err_lost[ERRI_BSCH]           = 1'b0;
  assign err_lost[ERRI_CP]             = 1'b0;

  // ------------------------------------------------------------ RAS and registers
  ri_ras_top #(
      .CFG(CFG)
  ) u_ras (
      .i_pclk     (i_pclk),
      .i_presetn  (rst_apb_n),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .i_pprot    (i_pprot),
      .o_prdata   (o_prdata),
      .o_pready   (o_pready),
      .o_pslverr  (o_pslverr),
      .i_clk      (i_clk),
      .i_rst_n    (rst_core_n),
      .i_test_en  (i_test_en),
      .o_csr      (csr),
      .o_csr_pulse(csr_pulse),
      .i_cp_sts   (cp_sts),
      .i_cp_evt   (cp_evt),
      .i_err      (unit_err),
      .i_ce_spm   (spm_ce),
      .i_ce_acc   (acc_ce),
      .i_inj_done (unit_inj_done),
      .i_err_lost (err_lost),
      .o_irq_done (o_irq_done),
      .o_irq_ce   (o_irq_ce),
      .o_irq_fatal(o_irq_fatal)
  );

  // ------------------------------------------------------------ command processor
  ri_cp_top #(
      .CFG(CFG)
  ) u_cp (
      .i_clk           (i_clk),
      .i_rst_n         (rst_core_n),
      .i_csr           (csr),
      .i_csr_pulse     (csr_pulse),
      .o_sts           (cp_sts),
      .o_evt           (cp_evt),
      .o_fetch_ar_valid(fetch_ar_valid),
      .i_fetch_ar_ready(fetch_ar_ready),
      .o_fetch_ar_addr (fetch_ar_addr),
      .o_fetch_ar_len  (fetch_ar_len),
      .i_fetch_r_valid (fetch_r_valid),
      .o_fetch_r_ready (fetch_r_ready),
      .i_fetch_r_data  (fetch_r_data),
      .i_fetch_r_poison(fetch_r_poison),
      .i_fetch_r_resp  (fetch_r_resp),
      .i_fetch_r_last  (fetch_r_last),
      .o_cpl_aw_valid  (cpl_aw_valid),
      .i_cpl_aw_ready  (cpl_aw_ready),
      .o_cpl_aw_addr   (cpl_aw_addr),
      .o_cpl_aw_len    (cpl_aw_len),
      .o_cpl_w_valid   (cpl_w_valid),
      .i_cpl_w_ready   (cpl_w_ready),
      .o_cpl_w_data    (cpl_w_data),
      .o_cpl_w_strb    (cpl_w_strb),
      .o_cpl_w_last    (cpl_w_last),
      .i_cpl_b_valid   (cpl_b_valid),
      .o_cpl_b_ready   (cpl_b_ready),
      .i_cpl_b_resp    (cpl_b_resp),
      .o_ld_task_valid (ld_task_valid),
      .i_ld_task_ready (ld_task_ready),
      .o_ld_task       (ld_task),
      .i_ld_done       (ld_done),
      .i_ld_result     (ld_result),
      .o_st_task_valid (st_task_valid),
      .i_st_task_ready (st_task_ready),
      .o_st_task       (st_task),
      .i_st_done       (st_done),
      .i_st_result     (st_result),
      .o_dma_abort     (dma_abort),
      .i_dma_idle      (dma_idle),
      .i_spm_wr_pend   (spm_wr_pend),
      .o_layer         (layer),
      .o_vpp_layer     (vpp_layer),
      .o_layer_valid   (layer_valid),
      .o_wsd_pre_valid (wsd_pre_valid),
      .o_wsd_pre_layer (wsd_pre_layer),
      .o_fill_valid    (fill_valid),
      .i_fill_ready    (fill_ready),
      .o_fill          (fill),
      .o_wjob_valid    (wjob_valid),
      .i_wjob_ready    (wjob_ready),
      .o_wjob          (wjob),
      .o_vjob_valid    (vjob_valid),
      .i_vjob_ready    (vjob_ready),
      .o_vjob          (vjob),
      .i_vpp_done      (vpp_done),
      .o_flush         (flush),
      .i_wsd_idle      (wsd_idle),
      .i_bsch_idle     (bsch_idle),
      .i_awin_idle     (awin_idle),
      .i_acc_idle      (acc_idle),
      .i_acc_upd_idle  (acc_upd_idle),
      .i_vpp_idle      (vpp_idle),
      .i_nz_slots      (nz_slots),
      .i_vpp_poison    (vpp_poison),
      .i_err           (unit_err),
      .i_acc_err_drain (acc_err_drain),
      .o_err           (unit_err[ERRI_CP]),
      .i_hung          (dma_hung)
  );

  // ------------------------------------------------------------ DMA and AXI manager
  ri_dma_top #(
      .CFG(CFG)
  ) u_dma (
      .i_clk              (i_clk),
      .i_rst_n            (rst_core_n),
      .i_csr              (csr),
      .i_ld_task_valid    (ld_task_valid),
      .o_ld_task_ready    (ld_task_ready),
      .i_ld_task          (ld_task),
      .o_ld_done          (ld_done),
      .o_ld_result        (ld_result),
      .i_st_task_valid    (st_task_valid),
      .o_st_task_ready    (st_task_ready),
      .i_st_task          (st_task),
      .o_st_done          (st_done),
      .o_st_result        (st_result),
      .i_abort            (dma_abort),
      .o_idle             (dma_idle),
      .i_fetch_ar_valid   (fetch_ar_valid),
      .o_fetch_ar_ready   (fetch_ar_ready),
      .i_fetch_ar_addr    (fetch_ar_addr),
      .i_fetch_ar_len     (fetch_ar_len),
      .o_fetch_r_valid    (fetch_r_valid),
      .i_fetch_r_ready    (fetch_r_ready),
      .o_fetch_r_data     (fetch_r_data),
      .o_fetch_r_poison   (fetch_r_poison),
      .o_fetch_r_resp     (fetch_r_resp),
      .o_fetch_r_last     (fetch_r_last),
      .i_cpl_aw_valid     (cpl_aw_valid),
      .o_cpl_aw_ready     (cpl_aw_ready),
      .i_cpl_aw_addr      (cpl_aw_addr),
      .i_cpl_aw_len       (cpl_aw_len),
      .i_cpl_w_valid      (cpl_w_valid),
      .o_cpl_w_ready      (cpl_w_ready),
      .i_cpl_w_data       (cpl_w_data),
      .i_cpl_w_strb       (cpl_w_strb),
      .i_cpl_w_last       (cpl_w_last),
      .o_cpl_b_valid      (cpl_b_valid),
      .i_cpl_b_ready      (cpl_b_ready),
      .o_cpl_b_resp       (cpl_b_resp),
      .o_spm_rd_valid     (spm_req_valid[SPM_P_DMA_RD]),
      .i_spm_rd_ready     (spm_req_ready[SPM_P_DMA_RD]),
      .o_spm_rd_addr      (spm_req_addr[SPM_P_DMA_RD]),
      .i_spm_rd_rsp_valid (spm_rsp_valid[SPM_P_DMA_RD]),
      .i_spm_rd_rsp_data  (spm_rsp_rdata[SPM_P_DMA_RD]),
      .i_spm_rd_rsp_poison(spm_rsp_poison[SPM_P_DMA_RD]),
      .o_spm_wr_valid     (spm_req_valid[SPM_P_DMA_WR]),
      .i_spm_wr_ready     (spm_req_ready[SPM_P_DMA_WR]),
      .o_spm_wr_addr      (spm_req_addr[SPM_P_DMA_WR]),
      .o_spm_wr_data      (spm_req_wdata[SPM_P_DMA_WR]),
      .o_spm_wr_strb      (spm_req_wstrb[SPM_P_DMA_WR]),
      .o_spm_wr_poison    (spm_req_wpoison[SPM_P_DMA_WR]),
      .o_axi_awvalid      (o_axi_awvalid),
      .i_axi_awready      (i_axi_awready),
      .o_axi_awid         (o_axi_awid),
      .o_axi_awaddr       (o_axi_awaddr),
      .o_axi_awlen        (o_axi_awlen),
      .o_axi_awsize       (o_axi_awsize),
      .o_axi_awburst      (o_axi_awburst),
      .o_axi_awcache      (o_axi_awcache),
      .o_axi_awprot       (o_axi_awprot),
      .o_axi_wvalid       (o_axi_wvalid),
      .i_axi_wready       (i_axi_wready),
      .o_axi_wdata        (o_axi_wdata),
      .o_axi_wstrb        (o_axi_wstrb),
      .o_axi_wlast        (o_axi_wlast),
      .o_axi_wpoison      (o_axi_wpoison),
      .i_axi_bvalid       (i_axi_bvalid),
      .o_axi_bready       (o_axi_bready),
      .i_axi_bid          (i_axi_bid),
      .i_axi_bresp        (i_axi_bresp),
      .o_axi_arvalid      (o_axi_arvalid),
      .i_axi_arready      (i_axi_arready),
      .o_axi_arid         (o_axi_arid),
      .o_axi_araddr       (o_axi_araddr),
      .o_axi_arlen        (o_axi_arlen),
      .o_axi_arsize       (o_axi_arsize),
      .o_axi_arburst      (o_axi_arburst),
      .o_axi_arcache      (o_axi_arcache),
      .o_axi_arprot       (o_axi_arprot),
      .i_axi_rvalid       (i_axi_rvalid),
      .o_axi_rready       (o_axi_rready),
      .i_axi_rid          (i_axi_rid),
      .i_axi_rdata        (i_axi_rdata),
      .i_axi_rresp        (i_axi_rresp),
      .i_axi_rlast        (i_axi_rlast),
      .i_axi_rpoison      (i_axi_rpoison),
      .o_err              (unit_err[ERRI_DMA]),
      .o_hung             (dma_hung),
      .o_err_lost         (err_lost[ERRI_DMA]),
      .o_inj_done         (unit_inj_done[ERRI_DMA])
  );

  // ------------------------------------------------------------ scratchpad
  ri_spm_top #(
      .CFG(CFG)
  ) u_spm (
      .i_clk        (i_clk),
      .i_rst_n      (rst_core_n),
      .i_csr        (csr),
      .i_req_valid  (spm_req_valid),
      .o_req_ready  (spm_req_ready),
      .i_req_we     (spm_req_we),
      .i_req_addr   (spm_req_addr),
      .i_req_wdata  (spm_req_wdata),
      .i_req_wstrb  (spm_req_wstrb),
      .i_req_wpoison(spm_req_wpoison),
      .o_rsp_valid  (spm_rsp_valid),
      .o_rsp_rdata  (spm_rsp_rdata),
      .o_rsp_poison (spm_rsp_poison),
      .o_err        (unit_err[ERRI_SPM]),
      .o_ce         (spm_ce),
      .o_inj_done   (unit_inj_done[ERRI_SPM]),
      .o_wr_pend    (spm_wr_pend)
  );

  // ------------------------------------------------------------ weight stream decoder
  ri_wsd_top #(
      .CFG(CFG)
  ) u_wsd (
      .i_clk            (i_clk),
      .i_rst_n          (rst_core_n),
      .i_csr            (csr),
      .o_inj_done       (unit_inj_done[ERRI_WSD]),
      .i_layer          (layer),
      .i_pre_valid      (wsd_pre_valid),
      .i_pre_layer      (wsd_pre_layer),
      .i_job_valid      (wjob_valid),
      .o_job_ready      (wjob_ready),
      .i_job            (wjob),
      .o_meta_valid     (spm_req_valid[SPM_P_WMETA]),
      .i_meta_ready     (spm_req_ready[SPM_P_WMETA]),
      .o_meta_addr      (spm_req_addr[SPM_P_WMETA]),
      .i_meta_rsp_valid (spm_rsp_valid[SPM_P_WMETA]),
      .i_meta_rsp_data  (spm_rsp_rdata[SPM_P_WMETA]),
      .i_meta_rsp_poison(spm_rsp_poison[SPM_P_WMETA]),
      .o_val_valid      (spm_req_valid[SPM_P_WVAL1:SPM_P_WVAL0]),
      .i_val_ready      (spm_req_ready[SPM_P_WVAL1:SPM_P_WVAL0]),
      .o_val_addr       (spm_req_addr[SPM_P_WVAL1:SPM_P_WVAL0]),
      .i_val_rsp_valid  (spm_rsp_valid[SPM_P_WVAL1:SPM_P_WVAL0]),
      .i_val_rsp_data   (spm_rsp_rdata[SPM_P_WVAL1:SPM_P_WVAL0]),
      .i_val_rsp_poison (spm_rsp_poison[SPM_P_WVAL1:SPM_P_WVAL0]),
      .o_tile_valid     (tile_valid),
      .o_tile           (tile),
      .i_tile_ready     (tile_ready),
      .o_wsc_valid      (wsc_valid),
      .o_wsc            (wsc),
      .i_wsc_ready      (wsc_ready),
      .i_flush          (flush),
      .o_idle           (wsd_idle),
      .o_err            (unit_err[ERRI_WSD])
  );

  // ------------------------------------------------------------ bitmap scheduler
  ri_bsch_top #(
      .CFG(CFG)
  ) u_bsch (
      .i_clk           (i_clk),
      .i_rst_n         (rst_core_n),
      .i_csr           (csr),
      .o_inj_done      (unit_inj_done[ERRI_BSCH]),
      .i_layer         (layer),
      .i_tile_valid    (tile_valid),
      .i_tile          (tile),
      .o_tile_ready    (tile_ready),
      .i_wsc_valid     (wsc_valid),
      .i_wsc           (wsc),
      .o_wsc_ready     (wsc_ready),
      .i_win_full      (win_full),
      .i_acc_hold      (acc_err_hold),
      .o_sel_valid     (sel_valid),
      .o_sel_grp       (sel_grp),
      .o_sel_kcol      (sel_kcol),
      .o_mac_valid     (mac_valid),
      .o_mac_dtype     (mac_dtype),
      .o_mac_slot_valid(mac_slot_valid),
      .o_mac_wt        (mac_wt),
      .o_mac_wpoison   (mac_wpoison),
      .o_acc_valid     (accg_valid),
      .o_acc_grp       (accg_grp),
      .o_acc_slot_valid(accg_slot_valid),
      .o_acc_row       (accg_row),
      .o_nz_slots      (nz_slots),
      .i_flush         (flush),
      .o_idle          (bsch_idle),
      .o_err           (unit_err[ERRI_BSCH])
  );

  // ------------------------------------------------------------ activation window
  ri_awin_top #(
      .CFG(CFG)
  ) u_awin (
      .i_clk           (i_clk),
      .i_rst_n         (rst_core_n),
      .i_test_en       (i_test_en),
      .i_csr           (csr),
      .o_inj_done      (unit_inj_done[ERRI_AWIN]),
      .i_layer         (layer),
      .i_fill_valid    (fill_valid),
      .o_fill_ready    (fill_ready),
      .i_fill          (fill),
      .o_spm_valid     (spm_req_valid[SPM_P_WIN]),
      .i_spm_ready     (spm_req_ready[SPM_P_WIN]),
      .o_spm_addr      (spm_req_addr[SPM_P_WIN]),
      .i_spm_rsp_valid (spm_rsp_valid[SPM_P_WIN]),
      .i_spm_rsp_data  (spm_rsp_rdata[SPM_P_WIN]),
      .i_spm_rsp_poison(spm_rsp_poison[SPM_P_WIN]),
      .o_win_full      (win_full),
      .i_sel_valid     (sel_valid),
      .i_sel_grp       (sel_grp),
      .i_sel_kcol      (sel_kcol),
      .o_act_valid     (act_valid),
      .o_act           (act),
      .o_act_poison    (act_poison),
      .i_flush         (flush),
      .o_idle          (awin_idle),
      .o_err           (unit_err[ERRI_AWIN])
  );

  // ------------------------------------------------------------ MAC array
  // The FP8 mode and formats are the front layer's: the command processor loads a compute
  // layer only while no group of the previous command is between the scheduler and the
  // accumulator, so every group in the array belongs to the layer register's command (the
  // check against each group's own grp fields is a_fp8_mode below).
  ri_mac_top #(
      .CFG(CFG)
  ) u_mac (
      .i_clk        (i_clk),
      .i_rst_n      (rst_core_n),
      .i_test_en    (i_test_en),
      .i_valid      (mac_valid),
      .i_dtype      (mac_dtype),
      .i_fp8        (layer.fp8),
      .i_act_e5m2   (layer.act_e5m2),
      .i_wt_e5m2    (layer.wt_e5m2),
      .i_slot_valid (mac_slot_valid),
      .i_wt         (mac_wt),
      .i_wpoison    (mac_wpoison),
      .i_act        (act),
      .i_act_poison (act_poison),
      .o_valid      (prod_valid),
      .o_prod       (prod),
      .o_prod_poison(prod_poison)
  );

  // ------------------------------------------------------------ accumulator buffer
  ri_acc_top #(
      .CFG(CFG)
  ) u_acc (
      .i_clk            (i_clk),
      .i_rst_n          (rst_core_n),
      .i_test_en        (i_test_en),
      .i_csr            (csr),
      .i_valid          (prod_valid),
      .i_prod           (prod),
      .i_prod_poison    (prod_poison),
      .i_grp_valid      (accg_valid),
      .i_grp            (accg_grp),
      .i_slot_valid     (accg_slot_valid),
      .i_row            (accg_row),
      .o_bank_full      (bank_full),
      .i_bank_release   (bank_release),
      .i_bank_release_id(bank_release_id),
      .i_drain_valid    (drain_req_valid),
      .i_drain_bank     (drain_req_bank),
      .i_drain_entry    (drain_req_entry),
      .o_drain_valid    (drain_rsp_valid),
      .o_drain_data     (drain_rsp_data),
      .o_drain_poison   (drain_rsp_poison),
      .i_flush          (flush),
      .o_idle           (acc_idle),
      .o_upd_idle       (acc_upd_idle),
      .o_err            (unit_err[ERRI_ACC]),
      .o_err_drain      (acc_err_drain),
      .o_err_hold       (acc_err_hold),
      .o_ce             (acc_ce),
      .o_inj_done       (unit_inj_done[ERRI_ACC])
  );

  // ------------------------------------------------------------ post-processor
  ri_vpp_top #(
      .CFG(CFG)
  ) u_vpp (
      .i_clk            (i_clk),
      .i_rst_n          (rst_core_n),
      .i_test_en        (i_test_en),
      .i_csr            (csr),
      .o_inj_done       (unit_inj_done[ERRI_VPP]),
      .i_layer          (vpp_layer),
      .i_job_valid      (vjob_valid),
      .o_job_ready      (vjob_ready),
      .i_job            (vjob),
      .o_job_done       (vpp_done),
      .i_bank_full      (bank_full),
      .o_bank_release   (bank_release),
      .o_bank_release_id(bank_release_id),
      .o_drain_valid    (drain_req_valid),
      .o_drain_bank     (drain_req_bank),
      .o_drain_entry    (drain_req_entry),
      .i_drain_valid    (drain_rsp_valid),
      .i_drain_data     (drain_rsp_data),
      .i_drain_poison   (drain_rsp_poison),
      .o_rd_valid       (spm_req_valid[SPM_P_VPP_RD]),
      .i_rd_ready       (spm_req_ready[SPM_P_VPP_RD]),
      .o_rd_addr        (spm_req_addr[SPM_P_VPP_RD]),
      .i_rd_rsp_valid   (spm_rsp_valid[SPM_P_VPP_RD]),
      .i_rd_rsp_data    (spm_rsp_rdata[SPM_P_VPP_RD]),
      .i_rd_rsp_poison  (spm_rsp_poison[SPM_P_VPP_RD]),
      .o_wr_valid       (spm_req_valid[SPM_P_VPP_WR]),
      .i_wr_ready       (spm_req_ready[SPM_P_VPP_WR]),
      .o_wr_addr        (spm_req_addr[SPM_P_VPP_WR]),
      .o_wr_data        (spm_req_wdata[SPM_P_VPP_WR]),
      .o_wr_strb        (spm_req_wstrb[SPM_P_VPP_WR]),
      .o_wr_poison      (spm_req_wpoison[SPM_P_VPP_WR]),
      .o_poison_cnt     (vpp_poison),
      .i_flush          (flush),
      .o_idle           (vpp_idle),
      .o_err            (unit_err[ERRI_VPP])
  );

  // ------------------------------------------------------------ elaboration checks
  if (!cfg_check(CFG)) begin : g_bad_cfg
    $error("ri_npu_top: unsupported configuration %0d", CONFIG);
  end
  if ($bits(dma_desc_t) != DESC_BYTES * 8 || $bits(cmp_desc_t) != DESC_BYTES * 8) begin : g_bad_desc
    $error("ri_npu_top: descriptor layout is not %0d bytes", DESC_BYTES);
  end
  if ($bits(cpl_rec_t) != CPL_BYTES * 8) begin : g_bad_cpl
    $error("ri_npu_top: completion record is not %0d bytes", CPL_BYTES);
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  // Compute jobs and bank releases happen only while a layer is loaded.
  a_no_layer_job :
  assert property (@(posedge i_clk) disable iff (!rst_core_n)
    (wjob_valid || fill_valid || vjob_valid) |-> layer_valid);
  a_vjob_after_layer :
  assert property (@(posedge i_clk) disable iff (!rst_core_n) bank_release |-> layer_valid);
  // A flush drops the groups in the scheduler's delay lines, the window's select stage
  // and the accumulator, while the MAC array (no flush) still moves its last operands out;
  // the accumulator ignores products without group information. The alignment checks
  // below hold outside that window of AWIN_SEL_LAT + MAC_LAT cycles after a flush.
  localparam int unsigned FLUSH_WIN = AWIN_SEL_LAT + MAC_LAT;
  logic [FLUSH_WIN-1:0] flush_q;
  always_ff @(posedge i_clk) begin
    if (!rst_core_n) flush_q <= '0;
    else flush_q <= {flush_q[FLUSH_WIN-2:0], flush};
  end
  // The window's registered select output and the scheduler's weight delay line describe
  // the same group in the same cycle.
  a_act_aligned :
  assert property (@(posedge i_clk) disable iff (!rst_core_n || flush || (flush_q != '0))
    act_valid == mac_valid);
  // Products reach the accumulator in the cycle of their row tags.
  a_prod_aligned :
  assert property (@(posedge i_clk) disable iff (!rst_core_n || flush || (flush_q != '0))
    prod_valid == accg_valid);
  // The FP8 mode and formats the MAC array took for a group (the layer's, MAC_LAT cycles
  // before the group reaches the accumulator) are the group's own.
  logic [2:0] mac_fp8_mode;
  logic [2:0] grp_fp8_mode;
  assign mac_fp8_mode = {layer.fp8, layer.act_e5m2 && layer.fp8, layer.wt_e5m2 && layer.fp8};
  assign grp_fp8_mode = {
    accg_grp.fp8, accg_grp.act_e5m2 && accg_grp.fp8, accg_grp.wt_e5m2 && accg_grp.fp8
  };
  logic [MAC_LAT-1:0][2:0] mac_fp8_mode_q;  // [MAC_LAT-1]: of the group at the accumulator
  always_ff @(posedge i_clk) begin
    mac_fp8_mode_q <= {mac_fp8_mode_q[MAC_LAT-2:0], mac_fp8_mode};
  end
  a_fp8_mode :
  assert property (@(posedge i_clk) disable iff (!rst_core_n || flush || (flush_q != '0))
    (accg_valid && !accg_grp.marker) |-> (grp_fp8_mode == mac_fp8_mode_q[MAC_LAT-1]));
`endif
endmodule
