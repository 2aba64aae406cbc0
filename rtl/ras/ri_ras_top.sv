// ri_ras_top: APB4 subordinate (APB clock), request/acknowledge CDC of one access at a
// time to the core-domain register file, first-error capture, corrected-error counters,
// injection controls, performance counters and the three level interrupts (core clock).
// An access while the core domain is in reset completes with PSLVERR.
// CDC: a request ri_hs_cdc (APB to core: address, direction, data, strobes) and a
// response ri_hs_cdc (core to APB: read data, error). Both sides of both CDCs are reset
// when either domain is: the core reset is synchronized into the APB domain and the
// combined APB-side reset back into the core domain (asynchronous assertion,
// synchronous release), so the core side leaves reset only after the APB side has.
// The APB front end sees the core reset through a further two-flop synchronizer and
// finishes a waiting transfer with PSLVERR when the core is in reset.
// Latency: APB setup to PREADY about 4-6 APB cycles at a 4:1 core:APB clock ratio.
// Interrupts: level, status AND enable, both registers of the core domain.
module ri_ras_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION
) (
    // APB4 subordinate, APB clock domain
    input  logic                    i_pclk,
    input  logic                    i_presetn,
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic       [      11:0] i_paddr,
    input  logic       [      31:0] i_pwdata,
    input  logic       [       3:0] i_pstrb,
    input  logic       [       2:0] i_pprot,
    output logic       [      31:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,
    // core clock domain
    input  logic                    i_clk,
    /* verilator lint_off SYNCASYNCNET */
    // The core reset also feeds the APB-domain reset synchronizer, whose flops take it
    // asynchronously so that a reset pulse no APB clock edge sees is still caught.
    input  logic                    i_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    i_test_en,    // scan: bypass the reset synchronizers
    output csr_t                    o_csr,
    output csr_pulse_t              o_csr_pulse,
    input  cp_sts_t                 i_cp_sts,
    input  cp_evt_t                 i_cp_evt,
    input  err_evt_t   [ERR_IN-1:0] i_err,
    input  logic                    i_ce_spm,
    input  logic                    i_ce_acc,
    // A unit applied a single-shot injection (pulse, per ERRI_* index; the command
    // processor reports its own through i_cp_evt.inj_done).
    input  logic       [ERR_IN-1:0] i_inj_done,
    // A unit dropped an error report (pulse, per ERRI_* index).
    input  logic       [ERR_IN-1:0] i_err_lost,
    // level interrupts, core clock
    output logic                    o_irq_done,
    output logic                    o_irq_ce,
    output logic                    o_irq_fatal
);

  import ri_ras_pkg::*;

  // ------------------------------------------------------------ resets
  logic core_rst_p_n;  // core reset in the APB domain (asynchronous assertion)
  logic core_alive;  // core out of reset, synchronized to the APB clock
  /* verilator lint_off SYNCASYNCNET */
  // Resets the APB-side CDC flops and feeds the core-domain reset synchronizer.
  logic cdc_p_rst_n;  // APB side of both CDCs
  /* verilator lint_on SYNCASYNCNET */
  logic cdc_p_rst_c_n;  // APB-side CDC reset in the core domain
  logic cdc_c_rst_n;  // core side of both CDCs

  ri_reset_sync u_core_rst_p (
      .i_clk    (i_pclk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .o_rst_n  (core_rst_p_n)
  );

  ri_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_core_alive (
      .i_clk  (i_pclk),
      .i_rst_n(i_presetn),
      .i_d    (core_rst_p_n),
      .o_q    (core_alive)
  );

  assign cdc_p_rst_n = i_presetn && core_rst_p_n;

  ri_reset_sync u_cdc_rst_c (
      .i_clk    (i_clk),
      .i_rst_n  (cdc_p_rst_n),
      .i_test_en(i_test_en),
      .o_rst_n  (cdc_p_rst_c_n)
  );

  assign cdc_c_rst_n = i_rst_n && cdc_p_rst_c_n;

  // ------------------------------------------------------------ APB front end
  logic     req_p_valid;
  logic     req_p_ready;
  ras_req_t req_p;
  logic     rsp_p_valid;
  logic     rsp_p_ready;
  ras_rsp_t rsp_p;

  ri_ras_apb u_apb (
      .i_pclk      (i_pclk),
      .i_presetn   (i_presetn),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pprot     (i_pprot),
      .o_prdata    (o_prdata),
      .o_pready    (o_pready),
      .o_pslverr   (o_pslverr),
      .i_core_alive(core_alive),
      .o_req_valid (req_p_valid),
      .i_req_ready (req_p_ready),
      .o_req       (req_p),
      .i_rsp_valid (rsp_p_valid),
      .o_rsp_ready (rsp_p_ready),
      .i_rsp       (rsp_p)
  );

  // ------------------------------------------------------------ clock-domain crossing
  logic     req_c_valid;
  logic     req_c_ready;
  ras_req_t req_c;
  logic     rsp_c_valid;
  logic     rsp_c_ready;
  ras_rsp_t rsp_c;

  ri_hs_cdc #(
      .WIDTH($bits(ras_req_t))
  ) u_req_cdc (
      .i_src_clk  (i_pclk),
      .i_src_rst_n(cdc_p_rst_n),
      .i_src_valid(req_p_valid),
      .o_src_ready(req_p_ready),
      .i_src_data (req_p),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(cdc_c_rst_n),
      .o_dst_valid(req_c_valid),
      .i_dst_ready(req_c_ready),
      .o_dst_data (req_c)
  );

  ri_hs_cdc #(
      .WIDTH($bits(ras_rsp_t))
  ) u_rsp_cdc (
      .i_src_clk  (i_clk),
      .i_src_rst_n(cdc_c_rst_n),
      .i_src_valid(rsp_c_valid),
      .o_src_ready(rsp_c_ready),
      .i_src_data (rsp_c),
      .i_dst_clk  (i_pclk),
      .i_dst_rst_n(cdc_p_rst_n),
      .o_dst_valid(rsp_p_valid),
      .i_dst_ready(rsp_p_ready),
      .o_dst_data (rsp_p)
  );

  // ------------------------------------------------------------ error log
  logic              ef_valid;
  logic              ef_multi;
  logic              ef_lost;
  logic [       3:0] ef_cls;
  logic [       3:0] ef_src;
  logic [AXI_AW-1:0] ef_addr;
  logic [      31:0] ef_info;
  logic [      15:0] ef_tag;
  logic [      31:0] ce_spm_cnt;
  logic [      31:0] ce_acc_cnt;
  logic              ce_evt;
  logic              fatal_evt;
  logic              clr_capture;
  logic              clr_ce;

  ri_ras_errlog u_errlog (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_err         (i_err),
      .i_cur_tag     (i_cp_sts.cur_tag),
      .i_ce_spm      (i_ce_spm),
      .i_ce_acc      (i_ce_acc),
      .i_err_lost    (i_err_lost),
      .i_clr_capture (clr_capture),
      .i_clr_ce      (clr_ce),
      .i_ce_threshold(o_csr.ce_threshold),
      .o_ef_valid    (ef_valid),
      .o_ef_multi    (ef_multi),
      .o_ef_lost     (ef_lost),
      .o_ef_cls      (ef_cls),
      .o_ef_src      (ef_src),
      .o_ef_addr     (ef_addr),
      .o_ef_info     (ef_info),
      .o_ef_tag      (ef_tag),
      .o_ce_spm_cnt  (ce_spm_cnt),
      .o_ce_acc_cnt  (ce_acc_cnt),
      .o_ce_evt      (ce_evt),
      .o_fatal_evt   (fatal_evt)
  );

  // ------------------------------------------------------------ performance counters
  logic [       63:0]       perf_cyc;
  logic [       31:0]       perf_cyc_hi;
  logic [       31:0]       perf_busy;
  logic [       31:0]       perf_cmds;
  logic                     perf_snap;
  logic [NUM_BAR-1:0]       perf_bar_wait;
  logic [NUM_BAR-1:0][31:0] perf_bar;

  always_comb begin
    perf_bar_wait            = '0;
    perf_bar_wait[BAR_LOAD]  = i_cp_sts.bar_load;
    perf_bar_wait[BAR_IN]    = i_cp_sts.bar_in;
    perf_bar_wait[BAR_OUT]   = i_cp_sts.bar_out;
    perf_bar_wait[BAR_STORE] = i_cp_sts.bar_store;
  end

  logic [31:0] unused_perf_cyc_hi;  // the upper word is read through the snapshot

  assign unused_perf_cyc_hi = perf_cyc[63:32];

  ri_ras_perf u_perf (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(o_csr.enable),
      .i_busy  (i_cp_sts.busy),
      .i_cons  (i_cp_sts.cons_index),
      .i_bar   (perf_bar_wait),
      .i_snap  (perf_snap),
      .o_cyc   (perf_cyc),
      .o_cyc_hi(perf_cyc_hi),
      .o_busy  (perf_busy),
      .o_cmds  (perf_cmds),
      .o_bar   (perf_bar)
  );

  // ------------------------------------------------------------ register file
  logic             inj_done;
  logic [IRQ_W-1:0] irq;

  // Any applied injection: scratchpad, accumulator, read data, or the command
  // processor's descriptor queue and FIFO targets.
  assign inj_done = (|i_inj_done) || i_cp_evt.inj_done;

  ri_ras_regs #(
      .CFG(CFG)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (req_c_valid),
      .o_req_ready  (req_c_ready),
      .i_req        (req_c),
      .o_rsp_valid  (rsp_c_valid),
      .i_rsp_ready  (rsp_c_ready),
      .o_rsp        (rsp_c),
      .o_csr        (o_csr),
      .o_csr_pulse  (o_csr_pulse),
      .i_cp_sts     (i_cp_sts),
      .i_cp_evt     (i_cp_evt),
      .i_ef_valid   (ef_valid),
      .i_ef_multi   (ef_multi),
      .i_ef_lost    (ef_lost),
      .i_ef_cls     (ef_cls),
      .i_ef_src     (ef_src),
      .i_ef_addr    (ef_addr),
      .i_ef_info    (ef_info),
      .i_ef_tag     (ef_tag),
      .i_ce_spm_cnt (ce_spm_cnt),
      .i_ce_acc_cnt (ce_acc_cnt),
      .i_ce_evt     (ce_evt),
      .i_fatal_evt  (fatal_evt),
      .o_clr_capture(clr_capture),
      .o_clr_ce     (clr_ce),
      .i_perf_cyc_lo(perf_cyc[31:0]),
      .i_perf_cyc_hi(perf_cyc_hi),
      .i_perf_busy  (perf_busy),
      .i_perf_cmds  (perf_cmds),
      .i_perf_bar   (perf_bar),
      .o_perf_snap  (perf_snap),
      .i_inj_done   (inj_done),
      .o_irq        (irq)
  );

  // The completion interrupt covers commands that completed (DONE) and commands that
  // aborted (CMD_ERR); each has its own status and enable bit.
  assign o_irq_done  = irq[ri_reg_pkg::IRQ_DONE] || irq[ri_reg_pkg::IRQ_CMD_ERR];
  assign o_irq_ce    = irq[ri_reg_pkg::IRQ_CE];
  assign o_irq_fatal = irq[ri_reg_pkg::IRQ_FATAL];

  // ------------------------------------------------------------ parameter checks
  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("ri_ras_top: unsupported configuration");
  end

`ifndef SYNTHESIS
  localparam int unsigned APB_TIMEOUT = 128;  // APB cycles, far above the CDC round trip

  a_irq_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_irq_done, o_irq_ce, o_irq_fatal}
  ))
  else $error("ri_ras_top: interrupt unknown");
  // No APB transfer hangs: PREADY follows within a bounded number of APB cycles while
  // the core clock runs (the bound covers both CDCs at the slowest supported ratio).
  a_apb_no_hang :
  assert property (@(posedge i_pclk) disable iff (!i_presetn)
    i_psel && !o_pready |-> ##[0:APB_TIMEOUT] o_pready)
  else $error("ri_ras_top: APB transfer did not complete");
`endif

endmodule
