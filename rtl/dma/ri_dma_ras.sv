// ri_dma_ras: error side of the DMA engine. The response watchdogs (ri_dma_wdog) watch
// the five AXI IDs in the order fetch, load 0, load 1, completion, store, from the
// manager's outstanding counters and grant and completion events, and time the abort
// drain (o_hung). The report queue (ri_dma_err) takes the load data errors, store write
// errors, timeouts and FIFO parity errors and sends one err_evt_t per cycle. The result
// routing (ri_dma_route) gives each port the first error of its own path in the cycle.
// The watchdog's issue-time parity (FIFO ID 33) leaves as o_wdog_par_err and comes back
// in i_par_ctrl_err with the unit's other parity errors.
// Latency: a timeout reaches o_err 3 cycles after the age reached the limit; other
// reports 1 cycle after their pulse (ri_dma_err); the routing is combinational.
module ri_dma_ras
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_VISION,
    localparam int unsigned RCW = $clog2(CFG.AXI_MAX_RD + 1),
    localparam int unsigned WCW = $clog2(CFG.AXI_MAX_WR + 1)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  csr_t                              i_csr,
    // outstanding bursts per read ID (fetch, load 0, load 1) and write ID (cpl, store)
    input  logic     [       2:0][   RCW-1:0] i_rd_cnt,
    input  logic     [       2:0]             i_rd_issue,
    input  logic     [       2:0]             i_rd_done,
    input  logic     [       1:0][   WCW-1:0] i_wr_cnt,
    input  logic     [       1:0]             i_wr_issue,
    input  logic     [       1:0]             i_wr_done,
    input  logic     [       1:0][AXI_AW-1:0] i_ld_oldest_addr,
    input  logic     [AXI_AW-1:0]             i_st_oldest_addr,
    // abort drain
    input  logic                              i_abort,
    input  logic                              i_idle,
    output logic                              o_hung,
    // issue-time parity (FIFO ID 33)
    input  logic                              i_wdog_flip,
    output logic                              o_wdog_push,
    output logic                              o_wdog_par_err,
    // path errors
    input  logic                              i_ld_err_valid,
    input  logic     [       3:0]             i_ld_err_cls,
    input  logic     [AXI_AW-1:0]             i_ld_err_addr,
    input  logic     [       1:0]             i_ld_err_resp,
    input  logic                              i_ld_err_ch,
    input  logic                              i_ld_job_perr,
    input  logic                              i_st_err_valid,
    input  logic     [AXI_AW-1:0]             i_st_err_addr,
    input  logic     [       1:0]             i_st_err_resp,
    input  logic                              i_st_job_perr,
    // FIFO parity errors, index f = FIFO ID fid_of(f)
    input  logic     [  NFID-1:0]             i_par_data_err,
    input  logic     [  NFID-1:0]             i_par_ctrl_err,
    // reports
    output err_evt_t                          o_err,
    output logic                              o_err_lost,
    // first error of each port's path in this cycle
    output logic                              o_ld_first_valid,
    output logic     [       3:0]             o_ld_first_cls,
    output logic     [AXI_AW-1:0]             o_ld_first_addr,
    output logic                              o_st_first_valid,
    output logic     [       3:0]             o_st_first_cls,
    output logic     [AXI_AW-1:0]             o_st_first_addr
);

  localparam int unsigned RI_FETCH = 0;
  localparam int unsigned RI_LD0 = 1;
  localparam int unsigned RI_LD1 = 2;
  localparam int unsigned WI_CPL = 0;
  localparam int unsigned WI_ST = 1;
  localparam int unsigned NID = 5;  // watchdog order: fetch, load0, load1, cpl, store
  localparam logic [NID-1:0][AXI_IDW-1:0] WD_IDS = {
    AXI_ID_STORE, AXI_ID_CPL, AXI_ID_LOAD1, AXI_ID_LOAD0, AXI_ID_FETCH
  };

  logic [    NID-1:0]             wd_busy;
  logic [    NID-1:0]             wd_done;
  logic [    NID-1:0]             wd_issue;
  logic [    NID-1:0][AXI_AW-1:0] wd_addr;
  logic                           to_valid;
  logic [AXI_IDW-1:0]             to_id;
  logic                           to_write;
  logic [ AXI_AW-1:0]             to_addr;

  // ---------------------------------------------------------------- watchdog
  assign wd_busy = {
    i_wr_cnt[WI_ST] != '0,
    i_wr_cnt[WI_CPL] != '0,
    i_rd_cnt[RI_LD1] != '0,
    i_rd_cnt[RI_LD0] != '0,
    i_rd_cnt[RI_FETCH] != '0
  };
  assign wd_done = {
    i_wr_done[WI_ST], i_wr_done[WI_CPL], i_rd_done[RI_LD1], i_rd_done[RI_LD0], i_rd_done[RI_FETCH]
  };
  assign wd_issue = {
    i_wr_issue[WI_ST],
    i_wr_issue[WI_CPL],
    i_rd_issue[RI_LD1],
    i_rd_issue[RI_LD0],
    i_rd_issue[RI_FETCH]
  };
  // Client IDs report no address: their clients know what they asked for.
  assign wd_addr = {
    i_st_oldest_addr, AXI_AW'(0), i_ld_oldest_addr[1], i_ld_oldest_addr[0], AXI_AW'(0)
  };

  ri_dma_wdog #(
      .NID   (NID),
      .NRD   (3),
      .IDS   (WD_IDS),
      .MAX_RD((CFG.AXI_MAX_RD / 2 > 0) ? CFG.AXI_MAX_RD / 2 : 1),
      .MAX_WR(CFG.AXI_MAX_WR)
  ) u_wdog (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_csr     (i_csr),
      .i_busy    (wd_busy),
      .i_issue   (wd_issue),
      .i_done    (wd_done),
      .i_addr    (wd_addr),
      .i_flip    (i_wdog_flip),
      .o_push    (o_wdog_push),
      .o_par_err (o_wdog_par_err),
      .o_to_valid(to_valid),
      .o_to_id   (to_id),
      .o_to_write(to_write),
      .o_to_addr (to_addr),
      .i_abort   (i_abort),
      .i_idle    (i_idle),
      .o_hung    (o_hung)
  );

  // ---------------------------------------------------------------- reports
  ri_dma_err u_err (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ld_valid    (i_ld_err_valid),
      .i_ld_cls      (i_ld_err_cls),
      .i_ld_addr     (i_ld_err_addr),
      .i_ld_resp     (i_ld_err_resp),
      .i_ld_ch       (i_ld_err_ch),
      .i_st_valid    (i_st_err_valid),
      .i_st_addr     (i_st_err_addr),
      .i_st_resp     (i_st_err_resp),
      .i_to_valid    (to_valid),
      .i_to_id       (to_id),
      .i_to_write    (to_write),
      .i_to_addr     (to_addr),
      .i_par_data_err(i_par_data_err),
      .i_par_ctrl_err(i_par_ctrl_err),
      .o_err         (o_err),
      .o_err_lost    (o_err_lost)
  );

  // ---------------------------------------------------------------- task results
  ri_dma_route u_route (
      .i_ld_err_valid(i_ld_err_valid),
      .i_ld_err_cls  (i_ld_err_cls),
      .i_ld_err_addr (i_ld_err_addr),
      .i_ld_job_perr (i_ld_job_perr),
      .i_st_err_valid(i_st_err_valid),
      .i_st_err_addr (i_st_err_addr),
      .i_st_job_perr (i_st_job_perr),
      .i_to_valid    (to_valid),
      .i_to_id       (to_id),
      .i_to_addr     (to_addr),
      .i_par_data_err(i_par_data_err),
      .i_par_ctrl_err(i_par_ctrl_err),
      .o_ld_valid    (o_ld_first_valid),
      .o_ld_cls      (o_ld_first_cls),
      .o_ld_addr     (o_ld_first_addr),
      .o_st_valid    (o_st_first_valid),
      .o_st_cls      (o_st_first_cls),
      .o_st_addr     (o_st_first_addr)
  );

`ifndef SYNTHESIS
  // A timeout names one of the five watched IDs.
  a_to_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    to_valid |-> (to_id == AXI_ID_FETCH) || (to_id == AXI_ID_LOAD0) || (to_id == AXI_ID_LOAD1)
                 || (to_id == AXI_ID_CPL) || (to_id == AXI_ID_STORE));
  // Parity errors of the watchdog come back into the report queue.
  a_wdog_par_loop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wdog_par_err |-> i_par_ctrl_err[FI_WDOG]);
`endif

endmodule
