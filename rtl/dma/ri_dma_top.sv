// ri_dma_top: 3-D strided DMA engine with read reorder buffer, and the AXI4 manager.
// Two task ports, load and store, run one task each at the same time: per port a task
// control with its row walk (ri_dma_task_ctl) feeds the load path (ri_dma_ld_path:
// bursts, reorder buffer, realigner, scratchpad writes) or the store path
// (ri_dma_st_path: scratchpad reads, realigner, W buffer, AW/W). o_ld_done / o_st_done
// pulse once per task of their port with its result (first error of that task, its
// poisoned 64-bit lanes), after the last scratchpad write (load) or B response (store);
// both may pulse in one cycle. The manager halves (ri_dma_axi_rd, ri_dma_axi_wr)
// arbitrate the paths and the fetch and completion clients onto one AXI4 port with
// registered AR/AW/W outputs, per-ID and total outstanding limits, RREADY always high;
// ri_dma_wdog watches every ID; ri_dma_creq holds the clients' requests. i_abort (level,
// held until o_idle) drains both ports: no new burst, outstanding responses accepted and
// dropped, each active task then pulses its done. o_idle: no task on either port, no
// load or store burst outstanding. o_err: one report per cycle (ri_dma_err); o_err_lost:
// a report dropped; o_hung: drain past its limit.
module ri_dma_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NBY = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA = spm_waddr_w(CFG)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  csr_t                     i_csr,
    // DMA load task port and store task port from the command processor
    input  logic                     i_ld_task_valid,
    output logic                     o_ld_task_ready,
    input  dma_task_t                i_ld_task,
    output logic                     o_ld_done,
    output dma_done_t                o_ld_result,
    input  logic                     i_st_task_valid,
    output logic                     o_st_task_ready,
    input  dma_task_t                i_st_task,
    output logic                     o_st_done,
    output dma_done_t                o_st_result,
    input  logic                     i_abort,
    output logic                     o_idle,
    // descriptor fetch read client
    input  logic                     i_fetch_ar_valid,
    output logic                     o_fetch_ar_ready,
    input  logic      [  AXI_AW-1:0] i_fetch_ar_addr,
    input  logic      [AXI_LENW-1:0] i_fetch_ar_len,
    output logic                     o_fetch_r_valid,
    input  logic                     i_fetch_r_ready,
    output logic      [      WB-1:0] o_fetch_r_data,
    output logic      [    NSUB-1:0] o_fetch_r_poison,
    output logic      [         1:0] o_fetch_r_resp,
    output logic                     o_fetch_r_last,
    // completion record write client
    input  logic                     i_cpl_aw_valid,
    output logic                     o_cpl_aw_ready,
    input  logic      [  AXI_AW-1:0] i_cpl_aw_addr,
    input  logic      [AXI_LENW-1:0] i_cpl_aw_len,
    input  logic                     i_cpl_w_valid,
    output logic                     o_cpl_w_ready,
    input  logic      [      WB-1:0] i_cpl_w_data,
    input  logic      [     NBY-1:0] i_cpl_w_strb,
    input  logic                     i_cpl_w_last,
    output logic                     o_cpl_b_valid,
    input  logic                     i_cpl_b_ready,
    output logic      [         1:0] o_cpl_b_resp,
    // scratchpad read port (store) and write port (load)
    output logic                     o_spm_rd_valid,
    input  logic                     i_spm_rd_ready,
    output logic      [      WA-1:0] o_spm_rd_addr,
    input  logic                     i_spm_rd_rsp_valid,
    input  logic      [      WB-1:0] i_spm_rd_rsp_data,
    input  logic      [    NSUB-1:0] i_spm_rd_rsp_poison,
    output logic                     o_spm_wr_valid,
    input  logic                     i_spm_wr_ready,
    output logic      [      WA-1:0] o_spm_wr_addr,
    output logic      [      WB-1:0] o_spm_wr_data,
    output logic      [     NBY-1:0] o_spm_wr_strb,
    output logic      [    NSUB-1:0] o_spm_wr_poison,
    // AXI4 manager with AXI5 poison
    output logic                     o_axi_awvalid,
    input  logic                     i_axi_awready,
    output logic      [ AXI_IDW-1:0] o_axi_awid,
    output logic      [  AXI_AW-1:0] o_axi_awaddr,
    output logic      [AXI_LENW-1:0] o_axi_awlen,
    output logic      [         2:0] o_axi_awsize,
    output logic      [         1:0] o_axi_awburst,
    output logic      [         3:0] o_axi_awcache,
    output logic      [         2:0] o_axi_awprot,
    output logic                     o_axi_wvalid,
    input  logic                     i_axi_wready,
    output logic      [      WB-1:0] o_axi_wdata,
    output logic      [     NBY-1:0] o_axi_wstrb,
    output logic                     o_axi_wlast,
    output logic      [    NSUB-1:0] o_axi_wpoison,
    input  logic                     i_axi_bvalid,
    output logic                     o_axi_bready,
    input  logic      [ AXI_IDW-1:0] i_axi_bid,
    input  logic      [         1:0] i_axi_bresp,
    output logic                     o_axi_arvalid,
    input  logic                     i_axi_arready,
    output logic      [ AXI_IDW-1:0] o_axi_arid,
    output logic      [  AXI_AW-1:0] o_axi_araddr,
    output logic      [AXI_LENW-1:0] o_axi_arlen,
    output logic      [         2:0] o_axi_arsize,
    output logic      [         1:0] o_axi_arburst,
    output logic      [         3:0] o_axi_arcache,
    output logic      [         2:0] o_axi_arprot,
    input  logic                     i_axi_rvalid,
    output logic                     o_axi_rready,
    input  logic      [ AXI_IDW-1:0] i_axi_rid,
    input  logic      [      WB-1:0] i_axi_rdata,
    input  logic      [         1:0] i_axi_rresp,
    input  logic                     i_axi_rlast,
    input  logic      [    NSUB-1:0] i_axi_rpoison,
    // reliability
    output err_evt_t                 o_err,
    output logic                     o_err_lost,           // a report was dropped (pulse)
    output logic                     o_hung,
    output logic                     o_inj_done
);

  // ---------------------------------------------------------------- elaboration checks
  if (!cfg_check(CFG)) begin : g_bad_cfg
    $error("ri_dma_top: unsupported configuration");
  end
  if (WB > 256 || (CFG.ROB_BEATS & (CFG.ROB_BEATS - 1)) != 0 || CFG.ROB_BEATS > 256)
  begin : g_bad_rob
    $error("ri_dma_top: beats up to 32 bytes and a power-of-two ROB of at most 256 beats");
  end
  if (CFG.AXI_MAX_RD < 2) begin : g_bad_rd
    $error("ri_dma_top: AXI_MAX_RD must allow one burst per load channel");
  end

  localparam int unsigned RCW = $clog2(CFG.AXI_MAX_RD + 1);
  localparam int unsigned WCW = $clog2(CFG.AXI_MAX_WR + 1);
  localparam int unsigned PLW = $clog2(NSUB + 1);
  localparam int unsigned RI_LD0 = 1;
  localparam int unsigned RI_LD1 = 2;
  localparam int unsigned WI_ST = 1;

  // ---------------------------------------------------------------- task control
  // One task control and row walk per port: a load task and a store task run at the
  // same time, each on its own path (the load path uses the AR/R channels and the
  // scratchpad write port, the store path the scratchpad read port and AW/W/B).
  logic                  ld_active;
  logic                  ld_row_valid;
  logic                  ld_row_ready;
  dma_row_t              ld_row;
  logic                  ld_busy;
  logic                  ld_drained;
  logic                  ld_flush;
  logic                  ld_first_valid;
  logic     [       3:0] ld_first_cls;
  logic     [AXI_AW-1:0] ld_first_addr;
  logic                  st_active;
  logic                  st_row_valid;
  logic                  st_row_ready;
  dma_row_t              st_row;
  logic                  st_busy;
  logic                  st_drained;
  logic                  st_flush;
  logic                  st_first_valid;
  logic     [       3:0] st_first_cls;
  logic     [AXI_AW-1:0] st_first_addr;
  logic     [   PLW-1:0] ld_pois_lanes;
  logic     [   PLW-1:0] st_pois_lanes;

  ri_dma_task_ctl #(
      .CFG(CFG),
      .DIR(1'b0),
      .PLW(PLW)
  ) u_ld_ctl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_task_valid  (i_ld_task_valid),
      .o_task_ready  (o_ld_task_ready),
      .i_task        (i_ld_task),
      .o_done        (o_ld_done),
      .o_result      (o_ld_result),
      .o_active      (ld_active),
      .i_abort       (i_abort),
      .o_row_valid   (ld_row_valid),
      .i_row_ready   (ld_row_ready),
      .o_row         (ld_row),
      .i_path_busy   (ld_busy),
      .i_path_drained(ld_drained),
      .o_flush       (ld_flush),
      .i_err_valid   (ld_first_valid),
      .i_err_cls     (ld_first_cls),
      .i_err_addr    (ld_first_addr),
      .i_poison_lanes(ld_pois_lanes)
  );

  ri_dma_task_ctl #(
      .CFG(CFG),
      .DIR(1'b1),
      .PLW(PLW)
  ) u_st_ctl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_task_valid  (i_st_task_valid),
      .o_task_ready  (o_st_task_ready),
      .i_task        (i_st_task),
      .o_done        (o_st_done),
      .o_result      (o_st_result),
      .o_active      (st_active),
      .i_abort       (i_abort),
      .o_row_valid   (st_row_valid),
      .i_row_ready   (st_row_ready),
      .o_row         (st_row),
      .i_path_busy   (st_busy),
      .i_path_drained(st_drained),
      .o_flush       (st_flush),
      .i_err_valid   (st_first_valid),
      .i_err_cls     (st_first_cls),
      .i_err_addr    (st_first_addr),
      .i_poison_lanes(st_pois_lanes)
  );

  // ---------------------------------------------------------------- AXI manager
  logic [         1:0]             ld_ar_valid;
  logic [         1:0]             ld_ar_ready;
  logic [         1:0][AXI_AW-1:0] ld_ar_addr;
  logic [         1:0][ BLENW-1:0] ld_ar_len;
  logic                            ld_r_valid;
  logic                            ld_r_ch;
  logic [      WB-1:0]             ld_r_data;
  logic [    NSUB-1:0]             ld_r_poison;
  logic [         1:0]             ld_r_resp;
  logic                            ld_r_last;
  logic [         2:0][   RCW-1:0] rd_cnt;
  logic [         2:0]             rd_issue;
  logic [         2:0]             rd_done;
  logic                            st_aw_valid;
  logic                            st_aw_ready;
  logic [  AXI_AW-1:0]             st_aw_addr;
  logic [   BLENW-1:0]             st_aw_len;
  logic                            st_w_valid;
  logic                            st_w_ready;
  logic [      WB-1:0]             st_w_data;
  logic [     NBY-1:0]             st_w_strb;
  logic [    NSUB-1:0]             st_w_poison;
  logic                            st_b_valid;
  logic [         1:0]             st_b_resp;
  logic [         1:0][   WCW-1:0] wr_cnt;
  logic [         1:0]             wr_issue;
  logic [         1:0]             wr_done;

  // ---------------------------------------------------------------- client requests
  // The command processor's AR, AW and W requests enter 2-entry FIFOs whose ready is a
  // register (ri_dma_creq, parity ID 31).
  logic                            fq_valid;
  logic                            fq_ready;
  logic [  AXI_AW-1:0]             fq_addr;
  logic [AXI_LENW-1:0]             fq_len;
  logic                            caq_valid;
  logic                            caq_ready;
  logic [  AXI_AW-1:0]             caq_addr;
  logic [AXI_LENW-1:0]             caq_len;
  logic                            cwq_valid;
  logic                            cwq_ready;
  logic [      WB-1:0]             cwq_data;
  logic [     NBY-1:0]             cwq_strb;
  logic                            cwq_last;

  // FIFO parity injection: index f is FIFO ID fid_of(f) (ri_dma_inj).
  logic [    NFID-1:0]             flip_data;
  logic [    NFID-1:0]             flip_ctrl;
  logic [    NFID-1:0]             flip_one;  // flip of a storage with one field
  logic [    NFID-1:0]             par_data_err;
  logic [    NFID-1:0]             par_ctrl_err;
  logic                            fb_push;
  logic                            wb_push;
  logic                            ld_job_push;
  logic                            st_row_push;
  logic                            wo_push;
  logic                            creq_push;
  logic                            cplb_push;
  logic                            wdog_push;
  logic                            rdata_inj_done;
  logic                            ld_job_perr;
  logic                            st_job_perr;

  ri_dma_creq #(
      .CFG(CFG)
  ) u_creq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fetch_ar_valid(i_fetch_ar_valid),
      .o_fetch_ar_ready(o_fetch_ar_ready),
      .i_fetch_ar_addr (i_fetch_ar_addr),
      .i_fetch_ar_len  (i_fetch_ar_len),
      .o_fetch_ar_valid(fq_valid),
      .i_fetch_ar_ready(fq_ready),
      .o_fetch_ar_addr (fq_addr),
      .o_fetch_ar_len  (fq_len),
      .i_cpl_aw_valid  (i_cpl_aw_valid),
      .o_cpl_aw_ready  (o_cpl_aw_ready),
      .i_cpl_aw_addr   (i_cpl_aw_addr),
      .i_cpl_aw_len    (i_cpl_aw_len),
      .o_cpl_aw_valid  (caq_valid),
      .i_cpl_aw_ready  (caq_ready),
      .o_cpl_aw_addr   (caq_addr),
      .o_cpl_aw_len    (caq_len),
      .i_cpl_w_valid   (i_cpl_w_valid),
      .o_cpl_w_ready   (o_cpl_w_ready),
      .i_cpl_w_data    (i_cpl_w_data),
      .i_cpl_w_strb    (i_cpl_w_strb),
      .i_cpl_w_last    (i_cpl_w_last),
      .o_cpl_w_valid   (cwq_valid),
      .i_cpl_w_ready   (cwq_ready),
      .o_cpl_w_data    (cwq_data),
      .o_cpl_w_strb    (cwq_strb),
      .o_cpl_w_last    (cwq_last),
      .i_flip          (flip_one[FI_CREQ]),
      .o_push          (creq_push),
      .o_par_err       (par_ctrl_err[FI_CREQ])
  );

  ri_dma_inj u_inj (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_csr           (i_csr),
      .i_rob_land      (ld_r_valid),
      .i_trk_push      (|(ld_ar_valid & ld_ar_ready)),
      .i_wb_push       (wb_push),
      .i_fb_push       (fb_push),
      .i_row_push      (st_row_push),
      .i_ld_job_push   (ld_job_push),
      .i_st_job_push   (st_row_push),
      .i_srsp_push     (i_spm_rd_rsp_valid),
      .i_btrk_push     (st_aw_valid && st_aw_ready),
      .i_wo_push       (wo_push),
      .i_creq_push     (creq_push),
      .i_cplb_push     (cplb_push),
      .i_wdog_push     (wdog_push),
      .i_rdata_inj_done(rdata_inj_done),
      .o_flip_data     (flip_data),
      .o_flip_ctrl     (flip_ctrl),
      .o_flip_one      (flip_one),
      .o_inj_done      (o_inj_done)
  );

  ri_dma_axi_rd #(
      .CFG(CFG)
  ) u_axi_rd (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_csr            (i_csr),
      .i_fetch_ar_valid (fq_valid),
      .o_fetch_ar_ready (fq_ready),
      .i_fetch_ar_addr  (fq_addr),
      .i_fetch_ar_len   (fq_len),
      .o_fetch_r_valid  (o_fetch_r_valid),
      .i_fetch_r_ready  (i_fetch_r_ready),
      .o_fetch_r_data   (o_fetch_r_data),
      .o_fetch_r_poison (o_fetch_r_poison),
      .o_fetch_r_resp   (o_fetch_r_resp),
      .o_fetch_r_last   (o_fetch_r_last),
      .i_ld_ar_valid    (ld_ar_valid),
      .o_ld_ar_ready    (ld_ar_ready),
      .i_ld_ar_addr     (ld_ar_addr),
      .i_ld_ar_len      (ld_ar_len),
      .o_ld_r_valid     (ld_r_valid),
      .o_ld_r_ch        (ld_r_ch),
      .o_ld_r_data      (ld_r_data),
      .o_ld_r_poison    (ld_r_poison),
      .o_ld_r_resp      (ld_r_resp),
      .o_ld_r_last      (ld_r_last),
      .o_rd_cnt         (rd_cnt),
      .o_rd_issue       (rd_issue),
      .o_rd_done        (rd_done),
      .o_inj_done       (rdata_inj_done),
      .i_fb_flip_data   (flip_data[FI_FETCH]),
      .i_fb_flip_ctrl   (flip_ctrl[FI_FETCH]),
      .o_fb_push        (fb_push),
      .o_fb_par_data_err(par_data_err[FI_FETCH]),
      .o_fb_par_ctrl_err(par_ctrl_err[FI_FETCH]),
      .o_axi_arvalid    (o_axi_arvalid),
      .i_axi_arready    (i_axi_arready),
      .o_axi_arid       (o_axi_arid),
      .o_axi_araddr     (o_axi_araddr),
      .o_axi_arlen      (o_axi_arlen),
      .o_axi_arsize     (o_axi_arsize),
      .o_axi_arburst    (o_axi_arburst),
      .o_axi_arcache    (o_axi_arcache),
      .o_axi_arprot     (o_axi_arprot),
      .i_axi_rvalid     (i_axi_rvalid),
      .o_axi_rready     (o_axi_rready),
      .i_axi_rid        (i_axi_rid),
      .i_axi_rdata      (i_axi_rdata),
      .i_axi_rresp      (i_axi_rresp),
      .i_axi_rlast      (i_axi_rlast),
      .i_axi_rpoison    (i_axi_rpoison)
  );

  ri_dma_axi_wr #(
      .CFG(CFG)
  ) u_axi_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cpl_aw_valid(caq_valid),
      .o_cpl_aw_ready(caq_ready),
      .i_cpl_aw_addr (caq_addr),
      .i_cpl_aw_len  (caq_len),
      .i_cpl_w_valid (cwq_valid),
      .o_cpl_w_ready (cwq_ready),
      .i_cpl_w_data  (cwq_data),
      .i_cpl_w_strb  (cwq_strb),
      .i_cpl_w_last  (cwq_last),
      .o_cpl_b_valid (o_cpl_b_valid),
      .i_cpl_b_ready (i_cpl_b_ready),
      .o_cpl_b_resp  (o_cpl_b_resp),
      .i_st_aw_valid (st_aw_valid),
      .o_st_aw_ready (st_aw_ready),
      .i_st_aw_addr  (st_aw_addr),
      .i_st_aw_len   (st_aw_len),
      .i_st_w_valid  (st_w_valid),
      .o_st_w_ready  (st_w_ready),
      .i_st_w_data   (st_w_data),
      .i_st_w_strb   (st_w_strb),
      .i_st_w_poison (st_w_poison),
      .o_st_b_valid  (st_b_valid),
      .o_st_b_resp   (st_b_resp),
      .o_wr_cnt      (wr_cnt),
      .o_wr_issue    (wr_issue),
      .o_wr_done     (wr_done),
      .i_wo_flip     (flip_one[FI_WORD]),
      .o_wo_push     (wo_push),
      .o_wo_par_err  (par_ctrl_err[FI_WORD]),
      .i_cplb_flip   (flip_one[FI_CPLB]),
      .o_cplb_push   (cplb_push),
      .o_cplb_par_err(par_ctrl_err[FI_CPLB]),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awcache (o_axi_awcache),
      .o_axi_awprot  (o_axi_awprot),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .o_axi_wpoison (o_axi_wpoison),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp)
  );

  // ---------------------------------------------------------------- load and store paths
  logic                          ld_err_valid;
  logic [       3:0]             ld_err_cls;
  logic [AXI_AW-1:0]             ld_err_addr;
  logic [       1:0]             ld_err_resp;
  logic                          ld_err_ch;
  logic [       1:0][AXI_AW-1:0] ld_oldest_addr;
  logic                          st_err_valid;
  logic [AXI_AW-1:0]             st_err_addr;
  logic [       1:0]             st_err_resp;
  logic [AXI_AW-1:0]             st_oldest_addr;

  ri_dma_ld_path #(
      .CFG(CFG)
  ) u_ld (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (ld_flush),
      .i_abort        (i_abort),
      .i_row_valid    (ld_row_valid),
      .o_row_ready    (ld_row_ready),
      .i_row          (ld_row),
      .o_ar_valid     (ld_ar_valid),
      .i_ar_ready     (ld_ar_ready),
      .o_ar_addr      (ld_ar_addr),
      .o_ar_len       (ld_ar_len),
      .i_r_valid      (ld_r_valid),
      .i_r_ch         (ld_r_ch),
      .i_r_data       (ld_r_data),
      .i_r_poison     (ld_r_poison),
      .i_r_resp       (ld_r_resp),
      .i_r_last       (ld_r_last),
      .o_spm_wr_valid (o_spm_wr_valid),
      .i_spm_wr_ready (i_spm_wr_ready),
      .o_spm_wr_addr  (o_spm_wr_addr),
      .o_spm_wr_data  (o_spm_wr_data),
      .o_spm_wr_strb  (o_spm_wr_strb),
      .o_spm_wr_poison(o_spm_wr_poison),
      .o_err_valid    (ld_err_valid),
      .o_err_cls      (ld_err_cls),
      .o_err_addr     (ld_err_addr),
      .o_err_resp     (ld_err_resp),
      .o_err_ch       (ld_err_ch),
      .i_flip_data    (flip_data[FI_LOAD]),
      .i_flip_ctrl    (flip_ctrl[FI_LOAD]),
      .o_par_data_err (par_data_err[FI_LOAD]),
      .o_par_ctrl_err (par_ctrl_err[FI_LOAD]),
      .i_flip_job     (flip_one[FI_RALN] && ld_job_push),
      .o_job_push     (ld_job_push),
      .o_par_job_err  (ld_job_perr),
      .o_oldest_addr  (ld_oldest_addr),
      .o_poison_lanes (ld_pois_lanes),
      .o_busy         (ld_busy),
      .o_drained      (ld_drained)
  );

  ri_dma_st_path #(
      .CFG(CFG)
  ) u_st (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (st_flush),
      .i_abort            (i_abort),
      .i_row_valid        (st_row_valid),
      .o_row_ready        (st_row_ready),
      .i_row              (st_row),
      .o_spm_rd_valid     (o_spm_rd_valid),
      .i_spm_rd_ready     (i_spm_rd_ready),
      .o_spm_rd_addr      (o_spm_rd_addr),
      .i_spm_rd_rsp_valid (i_spm_rd_rsp_valid),
      .i_spm_rd_rsp_data  (i_spm_rd_rsp_data),
      .i_spm_rd_rsp_poison(i_spm_rd_rsp_poison),
      .o_aw_valid         (st_aw_valid),
      .i_aw_ready         (st_aw_ready),
      .o_aw_addr          (st_aw_addr),
      .o_aw_len           (st_aw_len),
      .o_w_valid          (st_w_valid),
      .i_w_ready          (st_w_ready),
      .o_w_data           (st_w_data),
      .o_w_strb           (st_w_strb),
      .o_w_poison         (st_w_poison),
      .i_b_valid          (st_b_valid),
      .i_b_resp           (st_b_resp),
      .i_b_outstanding    (wr_cnt[WI_ST]),
      .i_flip_data        (flip_data[FI_STORE]),
      .i_flip_ctrl        (flip_ctrl[FI_STORE]),
      .o_par_data_err     (par_data_err[FI_STORE]),
      .o_par_ctrl_err     (par_ctrl_err[FI_STORE]),
      .o_wb_push          (wb_push),
      .i_flip_row         (flip_one[FI_ROW]),
      .i_flip_job         (flip_one[FI_RALN] && !ld_job_push),
      .i_flip_rsp         (flip_one[FI_SRSP]),
      .i_flip_btrk        (flip_one[FI_BTRK]),
      .o_row_push         (st_row_push),
      .o_par_row_err      (par_ctrl_err[FI_ROW]),
      .o_par_job_err      (st_job_perr),
      .o_par_rsp_err      (par_data_err[FI_SRSP]),
      .o_par_btrk_err     (par_ctrl_err[FI_BTRK]),
      .o_err_valid        (st_err_valid),
      .o_err_addr         (st_err_addr),
      .o_err_resp         (st_err_resp),
      .o_oldest_addr      (st_oldest_addr),
      .o_poison_lanes     (st_pois_lanes),
      .o_busy             (st_busy),
      .o_drained          (st_drained)
  );

  // ---------------------------------------------------------------- idle
  assign o_idle = !ld_active && !st_active && (rd_cnt[RI_LD0] == '0) && (rd_cnt[RI_LD1] == '0)
                  && (wr_cnt[WI_ST] == '0);

  // ---------------------------------------------------------------- error reports
  // Storage of one field reports on its control (24, 25, 27, 28, 31..33) or data (26)
  // field; the two paths' realigner job errors of one cycle make one report.
  assign par_ctrl_err[FI_RALN] = ld_job_perr || st_job_perr;
  assign par_data_err[FI_ROW] = 1'b0;
  assign par_data_err[FI_RALN] = 1'b0;
  assign par_ctrl_err[FI_SRSP] = 1'b0;
  assign par_data_err[FI_BTRK] = 1'b0;
  assign par_data_err[FI_WORD] = 1'b0;
  assign par_data_err[FI_CREQ] = 1'b0;
  assign par_data_err[FI_CPLB] = 1'b0;
  assign par_data_err[FI_WDOG] = 1'b0;

  // ---------------------------------------------------------------- watchdog, reports
  ri_dma_ras #(
      .CFG(CFG)
  ) u_ras (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_csr           (i_csr),
      .i_rd_cnt        (rd_cnt),
      .i_rd_issue      (rd_issue),
      .i_rd_done       (rd_done),
      .i_wr_cnt        (wr_cnt),
      .i_wr_issue      (wr_issue),
      .i_wr_done       (wr_done),
      .i_ld_oldest_addr(ld_oldest_addr),
      .i_st_oldest_addr(st_oldest_addr),
      .i_abort         (i_abort),
      .i_idle          (o_idle),
      .o_hung          (o_hung),
      .i_wdog_flip     (flip_one[FI_WDOG]),
      .o_wdog_push     (wdog_push),
      .o_wdog_par_err  (par_ctrl_err[FI_WDOG]),
      .i_ld_err_valid  (ld_err_valid),
      .i_ld_err_cls    (ld_err_cls),
      .i_ld_err_addr   (ld_err_addr),
      .i_ld_err_resp   (ld_err_resp),
      .i_ld_err_ch     (ld_err_ch),
      .i_ld_job_perr   (ld_job_perr),
      .i_st_err_valid  (st_err_valid),
      .i_st_err_addr   (st_err_addr),
      .i_st_err_resp   (st_err_resp),
      .i_st_job_perr   (st_job_perr),
      .i_par_data_err  (par_data_err),
      .i_par_ctrl_err  (par_ctrl_err),
      .o_err           (o_err),
      .o_err_lost      (o_err_lost),
      .o_ld_first_valid(ld_first_valid),
      .o_ld_first_cls  (ld_first_cls),
      .o_ld_first_addr (ld_first_addr),
      .o_st_first_valid(st_first_valid),
      .o_st_first_cls  (st_first_cls),
      .o_st_first_addr (st_first_addr)
  );

`ifndef SYNTHESIS
  // The command processor holds the abort until the engine is idle.
  a_abort_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_abort) |-> $past(o_idle));
  // Each path only works while its task is active.
  a_ld_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ld_active |-> !o_spm_wr_valid && (ld_ar_valid == 2'b00));
  a_st_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !st_active |-> !o_spm_rd_valid && !st_aw_valid && !st_w_valid);
`endif

endmodule
