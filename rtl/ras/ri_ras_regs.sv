// ri_ras_regs: core-domain register file. Takes one register access at a time from the
// request CDC into a local register, executes it the cycle after (write with byte
// strobes, read through the read multiplexer) and offers the response to the response
// CDC in that same cycle. Unmapped offsets, writes to read-only registers and the
// refused injection writes (an INJ_FIFO arm naming no storage, a mask write while armed)
// respond with an error and change nothing. Drives the configuration levels (o_csr), the
// one-cycle command pulses (o_csr_pulse), the interrupt status and enable registers and
// the injection arm bit.
// Handshakes: valid/ready from the request CDC; the response is offered only when the
// response CDC is ready, so it never has to be held. While i_acc_en is low (the CDCs'
// core sides in link reset, or a core reset not yet followed by one) no access is taken
// or executed and a taken one is dropped.
// Latency: request accepted -> register updated and response offered: 1 cycle. The
// pulses and the updated registers are visible in the cycle after the execute cycle.
module ri_ras_regs
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_reg_pkg::*;
  import ri_ras_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION
) (
    input  logic                           i_clk,          // core clock
    input  logic                           i_rst_n,        // core synchronous reset, active low
    input  logic                           i_acc_en,       // access path open (core-domain flops)
    // access from the request CDC
    input  logic                           i_req_valid,    // access available
    output logic                           o_req_ready,    // access taken
    input  ras_req_t                       i_req,          // access
    // response to the response CDC
    output logic                           o_rsp_valid,    // response offered
    input  logic                           i_rsp_ready,    // response CDC idle
    output ras_rsp_t                       o_rsp,          // response
    // register contents and pulses to the core
    output csr_t                           o_csr,          // configuration levels
    output csr_pulse_t                     o_csr_pulse,    // one-cycle command pulses
    // command processor
    input  cp_sts_t                        i_cp_sts,       // status levels
    input  cp_evt_t                        i_cp_evt,       // one-cycle events
    // error log
    input  logic                           i_ef_valid,     // first error captured
    input  logic                           i_ef_multi,     // further errors since the capture
    input  logic                           i_ef_lost,      // a unit dropped a report
    input  logic       [        3:0]       i_ef_cls,       // captured class
    input  logic       [        3:0]       i_ef_src,       // captured source
    input  logic       [ AXI_AW-1:0]       i_ef_addr,      // captured address
    input  logic       [       31:0]       i_ef_info,      // captured detail
    input  logic       [       15:0]       i_ef_tag,       // captured command tag
    input  logic       [       31:0]       i_ce_spm_cnt,   // corrected scratchpad errors
    input  logic       [       31:0]       i_ce_acc_cnt,   // corrected accumulator errors
    input  logic                           i_ce_evt,       // counted error at or past threshold
    input  logic                           i_fatal_evt,    // fatal-class error reported
    output logic                           o_clr_capture,  // ERR_CLEAR.CAPTURE written
    output logic                           o_clr_ce,       // ERR_CLEAR.CE written
    // performance counters
    input  logic       [       31:0]       i_perf_cyc_lo,  // cycles while enabled, lower word
    input  logic       [       31:0]       i_perf_cyc_hi,  // upper word latched at the LO read
    input  logic       [       31:0]       i_perf_busy,    // cycles with a command running
    input  logic       [       31:0]       i_perf_cmds,    // completion records written
    input  logic       [NUM_BAR-1:0][31:0] i_perf_bar,     // barrier-wait cycles, indexed BAR_*
    output logic                           o_perf_snap,    // PERF_CYC_LO read: latch upper word
    // injection
    input  logic                           i_inj_done,     // an armed injection was applied
    // interrupts
    output logic       [  IRQ_W-1:0]       o_irq           // status & enable
);

  localparam int unsigned RBW = RING_BASE_ALIGN;
  localparam int unsigned CBW = CPL_BASE_ALIGN;

  // ------------------------------------------------------------ access register
  logic            pend_r;
  logic            pend_nxt;
  ras_req_t        req_r;
  logic            exec;
  logic            mapped;
  logic            read_only;
  logic            acc_err;
  logic            inj_refuse;  // refused injection write (with the injection registers)
  logic            wr;
  logic     [31:0] wmask;
  logic     [31:0] rdata;

  // i_acc_en comes from core-domain flops only, so no reset of the other domain reaches
  // the write enables below except through a flop of this domain.
  assign o_req_ready = !pend_r && i_acc_en;
  assign exec        = pend_r && i_rsp_ready && i_acc_en;
  assign o_rsp_valid = exec;

  always_comb begin
    pend_nxt = pend_r;
    if (i_req_valid && o_req_ready) begin
      pend_nxt = 1'b1;
    end else if (exec) begin
      pend_nxt = 1'b0;
    end
  end

  // The access state is cleared by the core reset and for as long as the access path is
  // closed, which covers every cycle the response CDC's core side is in reset: an access
  // taken before a link reset never executes after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_acc_en) begin
      pend_r <= 1'b0;
    end else begin
      pend_r <= pend_nxt;
    end
  end

  // Registered in the core domain: decode and read paths start from local flops.
  always_ff @(posedge i_clk) begin
    if (i_req_valid && o_req_ready) begin
      req_r <= i_req;
    end
  end

  // ------------------------------------------------------------ decode
  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    unique case (req_r.addr)
      REG_ID, REG_CFG0, REG_CFG1, REG_STATUS, REG_RING_CONS, REG_ERR_FIRST0, REG_ERR_FIRST1,
      REG_ERR_FIRST2, REG_ERR_FIRST3, REG_CE_SPM, REG_CE_ACC, REG_PERF_CYC_LO,
      REG_PERF_CYC_HI, REG_PERF_BUSY, REG_PERF_CMDS, OFS_PERF_BAR_LOAD, OFS_PERF_BAR_IN,
      OFS_PERF_BAR_OUT, OFS_PERF_BAR_STORE:
      read_only = 1'b1;
      REG_CTRL, REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE, REG_RING_PROD,
      REG_CPL_BASE_LO, REG_CPL_BASE_HI, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_POLICY,
      REG_ERR_CLEAR, REG_CE_THRESH, REG_INJ_CTRL, REG_INJ_MASK_LO, REG_INJ_MASK_HI, REG_INJ_MASK_X,
      REG_WDOG_RD, REG_WDOG_WR, REG_DRAIN_LIMIT, REG_SCRUB_CTRL, REG_SCRUB_INTV,
      REG_STARVE_LIMIT:
      read_only = 1'b0;
      default: mapped = 1'b0;
    endcase
  end

  assign acc_err = !mapped || (req_r.write && read_only) || inj_refuse;
  assign wr      = exec && req_r.write && !acc_err;
  assign wmask   = {{8{req_r.strb[3]}}, {8{req_r.strb[2]}}, {8{req_r.strb[1]}}, {8{req_r.strb[0]}}};

  // Byte-strobed update of a register image.
  function automatic logic [31:0] wmerge(input logic [31:0] old, input logic [31:0] wdata,
                                         input logic [31:0] mask);
    return (old & ~mask) | (wdata & mask);
  endfunction

  function automatic logic wsel(input logic w, input logic [11:0] a, input logic [11:0] r);
    return w && (a == r);
  endfunction

  // ------------------------------------------------------------ control registers
  logic                enable_r;
  logic                stop_on_err_r;
  logic [AXI_AW-1:RBW] ring_base_r;
  logic [         3:0] ring_log2_r;
  logic [        15:0] ring_prod_r;
  logic [AXI_AW-1:CBW] cpl_base_r;
  logic [   POL_W-1:0] err_policy_r;
  logic [        31:0] ctrl_nxt;
  logic [  AXI_AW-1:0] ring_base_nxt;
  logic [         3:0] ring_log2_nxt;
  logic [        15:0] ring_prod_nxt;
  logic [  AXI_AW-1:0] cpl_base_nxt;
  logic [   POL_W-1:0] err_policy_nxt;
  logic [        31:0] ctrl_img;
  logic [     RBW-1:0] unused_ring_base_low;
  logic [     CBW-1:0] unused_cpl_base_low;
  logic [  AXI_AW-1:0] ring_base_img;
  logic [  AXI_AW-1:0] cpl_base_img;

  assign ctrl_img             = {30'd0, stop_on_err_r, enable_r};
  assign ring_base_img        = {ring_base_r, RBW'(0)};
  assign cpl_base_img         = {cpl_base_r, CBW'(0)};
  // Alignment bits are constant zero: writes to them are dropped.
  assign unused_ring_base_low = ring_base_nxt[RBW-1:0];
  assign unused_cpl_base_low  = cpl_base_nxt[CBW-1:0];

  always_comb begin
    ctrl_nxt = wmerge(ctrl_img, req_r.wdata, wmask);
    if (!wsel(wr, req_r.addr, REG_CTRL)) begin
      ctrl_nxt = ctrl_img;
    end
  end

  always_comb begin
    ring_base_nxt = ring_base_img;
    if (wsel(wr, req_r.addr, REG_RING_BASE_LO)) begin
      ring_base_nxt[31:0] = wmerge(ring_base_img[31:0], req_r.wdata, wmask);
    end
    if (wsel(wr, req_r.addr, REG_RING_BASE_HI)) begin
      ring_base_nxt[AXI_AW-1:32] =
          ADDR_HI_W'(wmerge(32'(ring_base_img[AXI_AW-1:32]), req_r.wdata, wmask));
    end
  end

  always_comb begin
    cpl_base_nxt = cpl_base_img;
    if (wsel(wr, req_r.addr, REG_CPL_BASE_LO)) begin
      cpl_base_nxt[31:0] = wmerge(cpl_base_img[31:0], req_r.wdata, wmask);
    end
    if (wsel(wr, req_r.addr, REG_CPL_BASE_HI)) begin
      cpl_base_nxt[AXI_AW-1:32] =
          ADDR_HI_W'(wmerge(32'(cpl_base_img[AXI_AW-1:32]), req_r.wdata, wmask));
    end
  end

  always_comb begin
    ring_log2_nxt  = ring_log2_r;
    ring_prod_nxt  = ring_prod_r;
    err_policy_nxt = err_policy_r;
    if (wsel(wr, req_r.addr, REG_RING_SIZE)) begin
      ring_log2_nxt = 4'(wmerge(32'(ring_log2_r), req_r.wdata, wmask));
    end
    if (wsel(wr, req_r.addr, REG_RING_PROD)) begin
      ring_prod_nxt = 16'(wmerge(32'(ring_prod_r), req_r.wdata, wmask));
    end
    if (wsel(wr, req_r.addr, REG_ERR_POLICY)) begin
      err_policy_nxt = POL_W'(wmerge(32'(err_policy_r), req_r.wdata, wmask));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r      <= 1'b0;
      stop_on_err_r <= 1'b0;
      ring_base_r   <= '0;
      ring_log2_r   <= RST_RING_LOG2;
      ring_prod_r   <= '0;
      cpl_base_r    <= '0;
      err_policy_r  <= '0;
    end else begin
      enable_r      <= ctrl_nxt[CTRL_ENABLE];
      stop_on_err_r <= ctrl_nxt[CTRL_STOP_ON_ERR];
      ring_base_r   <= ring_base_nxt[AXI_AW-1:RBW];
      ring_log2_r   <= ring_log2_nxt;
      ring_prod_r   <= ring_prod_nxt;
      cpl_base_r    <= cpl_base_nxt[AXI_AW-1:CBW];
      err_policy_r  <= err_policy_nxt;
    end
  end

  // ------------------------------------------------------------ limit registers
  logic [31:0] wdog_rd_r;
  logic [31:0] wdog_wr_r;
  logic [31:0] drain_r;
  logic        scrub_en_r;
  logic [23:0] scrub_intv_r;
  logic [ 7:0] starve_r;
  logic [15:0] ce_thresh_r;
  logic [31:0] wdog_rd_nxt;
  logic [31:0] wdog_wr_nxt;
  logic [31:0] drain_nxt;
  logic        scrub_en_nxt;
  logic [23:0] scrub_intv_nxt;
  logic [ 7:0] starve_nxt;
  logic [15:0] ce_thresh_nxt;

  always_comb begin
    wdog_rd_nxt = wdog_rd_r;
    wdog_wr_nxt = wdog_wr_r;
    drain_nxt   = drain_r;
    if (wsel(wr, req_r.addr, REG_WDOG_RD)) begin
      wdog_rd_nxt = wmerge(wdog_rd_r, req_r.wdata, wmask);
    end
    if (wsel(wr, req_r.addr, REG_WDOG_WR)) begin
      wdog_wr_nxt = wmerge(wdog_wr_r, req_r.wdata, wmask);
    end
    if (wsel(wr, req_r.addr, REG_DRAIN_LIMIT)) begin
      drain_nxt = wmerge(drain_r, req_r.wdata, wmask);
    end
  end

  always_comb begin
    scrub_en_nxt   = scrub_en_r;
    scrub_intv_nxt = scrub_intv_r;
    starve_nxt     = starve_r;
    ce_thresh_nxt  = ce_thresh_r;
    if (wsel(wr, req_r.addr, REG_SCRUB_CTRL)) begin
      scrub_en_nxt = 1'(wmerge(32'(scrub_en_r), req_r.wdata, wmask));
    end
    if (wsel(wr, req_r.addr, REG_SCRUB_INTV)) begin
      scrub_intv_nxt = 24'(wmerge(32'(scrub_intv_r), req_r.wdata, wmask));
    end
    if (wsel(wr, req_r.addr, REG_STARVE_LIMIT)) begin
      starve_nxt = 8'(wmerge(32'(starve_r), req_r.wdata, wmask));
    end
    if (wsel(wr, req_r.addr, REG_CE_THRESH)) begin
      ce_thresh_nxt = 16'(wmerge(32'(ce_thresh_r), req_r.wdata, wmask));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdog_rd_r    <= RST_WDOG;
      wdog_wr_r    <= RST_WDOG;
      drain_r      <= RST_DRAIN;
      scrub_en_r   <= 1'b0;
      scrub_intv_r <= RST_SCRUB_INTV;
      starve_r     <= RST_STARVE;
      ce_thresh_r  <= RST_CE_THRESH;
    end else begin
      wdog_rd_r    <= wdog_rd_nxt;
      wdog_wr_r    <= wdog_wr_nxt;
      drain_r      <= drain_nxt;
      scrub_en_r   <= scrub_en_nxt;
      scrub_intv_r <= scrub_intv_nxt;
      starve_r     <= starve_nxt;
      ce_thresh_r  <= ce_thresh_nxt;
    end
  end

  // ------------------------------------------------------------ injection registers
  logic [INJ_TARGET_W-1:0] inj_target_r;
  logic                    inj_every_r;
  logic                    inj_arm_r;
  logic [            72:0] inj_mask_r;
  logic [            31:0] inj_ctrl_img;
  logic [            31:0] inj_ctrl_nxt;
  logic                    inj_arm_nxt;
  logic [            72:0] inj_mask_nxt;

  assign inj_ctrl_img = {26'd0, inj_arm_r, inj_every_r, inj_target_r};

  // Refused injection writes (PSLVERR, nothing changes), so that software cannot arm an
  // injection that is never applied: an INJ_CTRL write whose value after the byte
  // strobes has ARM set with TARGET INJ_FIFO while the mask names no storage
  // (inj_mask[FIFO_ID_W-1:0] >= FIFO_IDS), and any INJ_MASK_* write while ARM is set (an
  // armed injection's mask never changes under it, so a valid ID stays valid). Both are
  // decided from the registers in the execute cycle: ARM cleared by an applied single
  // shot in that same cycle still counts as set.
  always_comb begin
    logic [31:0] ctrl_w;
    logic        arm_fifo;
    logic        bad_id;
    logic        is_mask;
    ctrl_w = wmerge(inj_ctrl_img, req_r.wdata, wmask);
    arm_fifo = ctrl_w[INJ_ARM] && (ctrl_w[INJ_TARGET_LSB+:INJ_TARGET_W] == INJ_TARGET_W'(INJ_FIFO));
    bad_id = (32'(inj_fifo_id(inj_mask_r)) >= FIFO_IDS);
    is_mask    = (req_r.addr == REG_INJ_MASK_LO) || (req_r.addr == REG_INJ_MASK_HI) ||
                 (req_r.addr == REG_INJ_MASK_X);
    inj_refuse = req_r.write && (((req_r.addr == REG_INJ_CTRL) && arm_fifo && bad_id) ||
                                 (is_mask && inj_arm_r));
  end

  always_comb begin
    inj_ctrl_nxt = inj_ctrl_img;
    if (wsel(wr, req_r.addr, REG_INJ_CTRL)) begin
      inj_ctrl_nxt = wmerge(inj_ctrl_img, req_r.wdata, wmask);
    end
  end

  // A single-shot injection disarms once applied; a software write in the same cycle
  // wins, because it reflects the newer intent.
  always_comb begin
    inj_arm_nxt = inj_ctrl_nxt[INJ_ARM];
    if (i_inj_done && !inj_every_r && !wsel(wr, req_r.addr, REG_INJ_CTRL)) begin
      inj_arm_nxt = 1'b0;
    end
  end

  always_comb begin
    inj_mask_nxt = inj_mask_r;
    if (wsel(wr, req_r.addr, REG_INJ_MASK_LO)) begin
      inj_mask_nxt[31:0] = wmerge(inj_mask_r[31:0], req_r.wdata, wmask);
    end
    if (wsel(wr, req_r.addr, REG_INJ_MASK_HI)) begin
      inj_mask_nxt[63:32] = wmerge(inj_mask_r[63:32], req_r.wdata, wmask);
    end
    if (wsel(wr, req_r.addr, REG_INJ_MASK_X)) begin
      inj_mask_nxt[72:64] = 9'(wmerge({23'b0, inj_mask_r[72:64]}, req_r.wdata, wmask));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_target_r <= '0;
      inj_every_r  <= 1'b0;
      inj_arm_r    <= 1'b0;
      inj_mask_r   <= '0;
    end else begin
      inj_target_r <= inj_ctrl_nxt[INJ_TARGET_LSB+:INJ_TARGET_W];
      inj_every_r  <= inj_ctrl_nxt[INJ_EVERY];
      inj_arm_r    <= inj_arm_nxt;
      inj_mask_r   <= inj_mask_nxt;
    end
  end

  // ------------------------------------------------------------ interrupts
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_enable_nxt;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_w1c;
  logic             unused_cp_inj_done;  // counted by ri_ras_top with the other sources

  assign unused_cp_inj_done = i_cp_evt.inj_done;

  // The barrier-wait levels are counted by ri_ras_perf and read through i_perf_bar.
  logic [NUM_BAR-1:0] unused_cp_bar;

  assign unused_cp_bar = {i_cp_sts.bar_store, i_cp_sts.bar_out, i_cp_sts.bar_in, i_cp_sts.bar_load};

  always_comb begin
    irq_set              = '0;
    irq_set[IRQ_DONE]    = i_cp_evt.done;
    irq_set[IRQ_CE]      = i_ce_evt;
    irq_set[IRQ_FATAL]   = i_cp_evt.fatal || i_fatal_evt;
    irq_set[IRQ_CMD_ERR] = i_cp_evt.cmd_err;
  end

  assign irq_w1c = wsel(
      wr, req_r.addr, REG_IRQ_STATUS
  ) ? (req_r.wdata[IRQ_W-1:0] & wmask[IRQ_W-1:0]) : '0;

  // An event in the cycle of the clearing write stays set: no event is lost.
  always_comb begin
    irq_status_nxt = (irq_status_r & ~irq_w1c) | irq_set;
  end

  always_comb begin
    irq_enable_nxt = irq_enable_r;
    if (wsel(wr, req_r.addr, REG_IRQ_ENABLE)) begin
      irq_enable_nxt = IRQ_W'(wmerge(32'(irq_enable_r), req_r.wdata, wmask));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
    end
  end

  assign o_irq = irq_status_r & irq_enable_r;

  // ------------------------------------------------------------ pulses
  csr_pulse_t pulse_r;
  csr_pulse_t pulse_nxt;

  always_comb begin
    pulse_nxt = '0;
    pulse_nxt.resume = wsel(wr, req_r.addr, REG_CTRL) && req_r.strb[0] && req_r.wdata[CTRL_RESUME];
    pulse_nxt.sw_abort = wsel(wr, req_r.addr, REG_CTRL) && req_r.strb[0] &&
        req_r.wdata[CTRL_SW_ABORT];
    pulse_nxt.doorbell = wsel(wr, req_r.addr, REG_RING_PROD) && (req_r.strb[1:0] != '0);
    pulse_nxt.err_clear = o_clr_capture;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_r <= '0;
    end else begin
      pulse_r <= pulse_nxt;
    end
  end

  assign o_csr_pulse = pulse_r;
  assign o_clr_capture = wsel(
      wr, req_r.addr, REG_ERR_CLEAR
  ) && req_r.strb[0] && req_r.wdata[ECLR_CAPTURE];
  assign o_clr_ce = wsel(wr, req_r.addr, REG_ERR_CLEAR) && req_r.strb[0] && req_r.wdata[ECLR_CE];
  assign o_perf_snap = exec && !req_r.write && (req_r.addr == REG_PERF_CYC_LO);

  // ------------------------------------------------------------ configuration levels
  always_comb begin
    o_csr                = '0;
    o_csr.enable         = enable_r;
    o_csr.stop_on_error  = stop_on_err_r;
    o_csr.ring_base      = ring_base_img;
    o_csr.ring_log2      = ring_log2_r;
    o_csr.ring_prod      = ring_prod_r;
    o_csr.cpl_base       = cpl_base_img;
    o_csr.err_policy     = err_policy_r;
    o_csr.wdog_rd_limit  = wdog_rd_r;
    o_csr.wdog_wr_limit  = wdog_wr_r;
    o_csr.drain_limit    = drain_r;
    o_csr.scrub_en       = scrub_en_r;
    o_csr.scrub_interval = scrub_intv_r;
    o_csr.starve_limit   = starve_r;
    o_csr.ce_threshold   = ce_thresh_r;
    o_csr.inj_target     = inj_target_r;
    o_csr.inj_every      = inj_every_r;
    o_csr.inj_arm        = inj_arm_r;
    o_csr.inj_mask       = inj_mask_r;
  end

  // ------------------------------------------------------------ read multiplexer
  localparam logic [31:0] CFG0_VALUE = (32'(CFG.NUM_SLOTS) << CFG0_SLOTS_LSB) |
                                       (32'(CFG.NUM_LANES) << CFG0_LANES_LSB) |
                                       (32'(CFG.SPM_BANKS) << CFG0_BANKS_LSB) |
                                       (32'(CFG.DQ_DEPTH) << CFG0_DQ_LSB);
  localparam logic [31:0] CFG1_VALUE = (32'(CFG.SPM_BYTES / 1024) << CFG1_SPM_KIB_LSB) |
                                       (32'(CFG.ACC_BYTES / 1024) << CFG1_ACC_KIB_LSB) |
                                       (32'(CFG.WORD_BITS / 8) << CFG1_AXI_BY_LSB);

  always_comb begin
    rdata = '0;
    unique case (req_r.addr)
      REG_ID:             rdata = ID_VALUE;
      REG_CFG0:           rdata = CFG0_VALUE;
      REG_CFG1:           rdata = CFG1_VALUE;
      REG_CTRL:           rdata = ctrl_img;
      REG_STATUS: begin
        rdata[STS_BUSY]        = i_cp_sts.busy;
        rdata[STS_STOPPED]     = i_cp_sts.stopped;
        rdata[STS_FATAL]       = i_cp_sts.fatal;
        rdata[STS_DQ_LSB+:8]   = i_cp_sts.dq_count;
        rdata[STS_TAG_LSB+:16] = i_cp_sts.cur_tag;
      end
      REG_RING_BASE_LO:   rdata = ring_base_img[31:0];
      REG_RING_BASE_HI:   rdata = 32'(ring_base_img[AXI_AW-1:32]);
      REG_RING_SIZE:      rdata = 32'(ring_log2_r);
      REG_RING_PROD:      rdata = 32'(ring_prod_r);
      REG_RING_CONS:      rdata = 32'(i_cp_sts.cons_index);
      REG_CPL_BASE_LO:    rdata = cpl_base_img[31:0];
      REG_CPL_BASE_HI:    rdata = 32'(cpl_base_img[AXI_AW-1:32]);
      REG_IRQ_STATUS:     rdata = 32'(irq_status_r);
      REG_IRQ_ENABLE:     rdata = 32'(irq_enable_r);
      REG_ERR_POLICY:     rdata = 32'(err_policy_r);
      REG_ERR_FIRST0: begin
        rdata[EF0_VALID]      = i_ef_valid;
        rdata[EF0_MULTI]      = i_ef_multi;
        rdata[EF0_LOST]       = i_ef_lost;
        rdata[EF0_CLS_LSB+:4] = i_ef_cls;
        rdata[EF0_SRC_LSB+:4] = i_ef_src;
      end
      REG_ERR_FIRST1:     rdata = i_ef_addr[31:0];
      REG_ERR_FIRST2: begin
        rdata[EF2_ADDR_LSB+:ADDR_HI_W] = i_ef_addr[AXI_AW-1:32];
        rdata[EF2_TAG_LSB+:16]         = i_ef_tag;
      end
      REG_ERR_FIRST3:     rdata = i_ef_info;
      REG_CE_SPM:         rdata = i_ce_spm_cnt;
      REG_CE_ACC:         rdata = i_ce_acc_cnt;
      REG_CE_THRESH:      rdata = 32'(ce_thresh_r);
      REG_INJ_CTRL:       rdata = inj_ctrl_img;
      REG_INJ_MASK_LO:    rdata = inj_mask_r[31:0];
      REG_INJ_MASK_HI:    rdata = inj_mask_r[63:32];
      REG_INJ_MASK_X:     rdata = {23'b0, inj_mask_r[72:64]};
      REG_WDOG_RD:        rdata = wdog_rd_r;
      REG_WDOG_WR:        rdata = wdog_wr_r;
      REG_DRAIN_LIMIT:    rdata = drain_r;
      REG_SCRUB_CTRL:     rdata = 32'(scrub_en_r);
      REG_SCRUB_INTV:     rdata = 32'(scrub_intv_r);
      REG_STARVE_LIMIT:   rdata = 32'(starve_r);
      REG_PERF_CYC_LO:    rdata = i_perf_cyc_lo;
      REG_PERF_CYC_HI:    rdata = i_perf_cyc_hi;
      REG_PERF_BUSY:      rdata = i_perf_busy;
      REG_PERF_CMDS:      rdata = i_perf_cmds;
      OFS_PERF_BAR_LOAD:  rdata = i_perf_bar[BAR_LOAD];
      OFS_PERF_BAR_IN:    rdata = i_perf_bar[BAR_IN];
      OFS_PERF_BAR_OUT:   rdata = i_perf_bar[BAR_OUT];
      OFS_PERF_BAR_STORE: rdata = i_perf_bar[BAR_STORE];
      default:            rdata = '0;
    endcase
  end

  assign o_rsp.rdata = (acc_err || req_r.write) ? '0 : rdata;
  assign o_rsp.error = acc_err;

  // ------------------------------------------------------------ parameter checks
  if (CFG.NUM_SLOTS > 255 || CFG.NUM_LANES > 255 || CFG.SPM_BANKS > 255 ||
      CFG.DQ_DEPTH > 255) begin : g_cfg0_check
    $error("ri_ras_regs: CFG0 fields are 8 bits");
  end
  if (CFG.SPM_BYTES / 1024 > 65535 || CFG.ACC_BYTES / 1024 > 255 ||
      CFG.WORD_BITS / 8 > 255) begin : g_cfg1_check
    $error("ri_ras_regs: CFG1 fields overflow");
  end

`ifndef SYNTHESIS
  // One access at a time: a new access is only taken with none pending.
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid && o_req_ready |-> !pend_r)
  else $error("ri_ras_regs: access taken while one is pending");
  a_rsp_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> pend_r && i_rsp_ready)
  else $error("ri_ras_regs: response without an access");
  // A closed access path takes and executes nothing and holds no access.
  a_acc_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_acc_en |-> !o_req_ready && !o_rsp_valid ##1 !pend_r)
  else $error("ri_ras_regs: access path used while closed");
  a_exec_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec |=> !pend_r)
  else $error("ri_ras_regs: access executed twice");
  a_pulse_onecycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_csr_pulse != '0) |=> (o_csr_pulse == '0))
  else $error("ri_ras_regs: command pulse longer than one cycle");
  // No armed injection names a storage that does not exist: it would never be applied.
  a_inj_fifo_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inj_arm_r && (inj_target_r == INJ_TARGET_W'(INJ_FIFO)) |->
      (32'(inj_fifo_id(
      inj_mask_r
  )) < FIFO_IDS))
  else $error("ri_ras_regs: INJ_FIFO armed with an ID that names no storage");
  // The mask of an armed injection does not change.
  a_inj_mask_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inj_arm_r |=> $stable(inj_mask_r))
  else $error("ri_ras_regs: injection mask changed while armed");
  a_ring_log2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr && req_r.addr == REG_RING_SIZE && req_r.strb[0] |=> ring_log2_r == $past(
      req_r.wdata[3:0]
  ))
  else $error("ri_ras_regs: RING_SIZE write lost");
`endif

endmodule
