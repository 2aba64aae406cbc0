// ri_cp_rec: record state of the execution sequencer (ri_cp_exec). Registers the event
// inputs once (unit reports, DMA results, software abort, job FIFO parity, statistics),
// sorts the unit reports (reports of no command: scrubber, fetch and record TIMEOUTs,
// the DMA's descriptor-fetch buffer parity; with a back command in flight the reports of
// the post-processor, the accumulator's drain path and the scratchpad's post-processor
// ports go to the back command), classifies the events of the front and the back command
// (two ri_cp_ev) and keeps each command's record state: first error, abort and data
// flags, cycles, non-zero MAC slots and poisoned lanes. Raises the own reports of a
// rejected descriptor, a record write error, a software abort and a job FIFO parity
// error, and presents the record to hand over (the back record while there is a back
// command). The sequencer's phase inputs (i_active, i_fresh, i_restart, ...) are
// combinational from its state; every output is a function of registers (this module's,
// the sequencer's back-command flag and ring index, the policy register) except the
// rejected-descriptor report, which is taken with the command at its dispatch.
// Latency: an input event is classified one cycle after it arrives (input registers).
module ri_cp_rec
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    parameter int unsigned OWN_N = 4  // own report kinds: OWN_REJ, OWN_WR, OWN_SW, OWN_FIFO
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic      [ POL_W-1:0]      i_err_policy,
    input  logic                        i_sw_abort,       // software abort pulse
    // checked command (taken with i_fresh)
    /* verilator lint_off UNUSEDSIGNAL */  // kind, tag, irq_en and the reject fields only
    input  cp_cmd_t                     i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    // sequencer phase
    input  logic                        i_active,         // between dispatch and record
    input  logic                        i_fresh,          // the checked command is taken
    input  logic                        i_dispatch,       // dispatch from idle
    input  logic                        i_restart,        // dispatch or overlap: counts restart
    input  logic                        i_ovl,            // overlap: front becomes back
    input  logic                        i_rej,            // a rejected command is dispatched
    input  logic                        i_in_rec,         // record hand-over state
    input  logic                        i_fr_push,        // front record handed over
    input  logic                        i_bk_v,           // a back command is in flight
    input  logic      [AXI_AW-1:0]      i_desc_addr,      // descriptor of the oldest command
    input  logic      [      15:0]      i_exec_idx,       // its ring index
    // event sources
    input  logic                        i_fifo_par,       // pulse: front job FIFO parity
    input  logic                        i_fifo_par_back,  // pulse: back job FIFO parity
    input  logic                        i_rec_bus_err,    // pulse: record write error
    input  logic      [AXI_AW-1:0]      i_rec_addr,
    input  logic                        i_ld_done,
    input  dma_done_t                   i_ld_result,
    input  logic                        i_st_done,
    input  dma_done_t                   i_st_result,
    input  logic      [       7:0]      i_nz_slots,
    input  logic      [       7:0]      i_vpp_poison,
    input  err_evt_t  [ERR_IN-1:0]      i_err,
    input  logic                        i_acc_err_drain,
    // classified events and flags for the sequencer
    output logic                        o_ev_any,         // front command event
    output logic                        o_bev_any,        // back command event
    output logic                        o_bev_aborts,     // ... that aborts
    output logic                        o_fr_abort,       // front abort requested
    output logic                        o_bk_abort,       // back abort requested
    output logic      [ERR_IN-1:0]      o_rpt_v,          // registered unit reports: valid
    output logic      [ERR_IN-1:0][3:0] o_rpt_cls,        // ... and class
    output logic                        o_fetch_to,       // fetch-ID TIMEOUT registered
    output logic                        o_rec_to,         // record-ID TIMEOUT registered
    output logic      [      15:0]      o_cur_tag,
    // own reports by kind (pulses)
    output err_evt_t  [ OWN_N-1:0]      o_own_evt,
    // record to hand over
    output cpl_rec_t                    o_rec,
    output logic                        o_rec_irq_en,
    output logic                        o_rec_aborted
);

  localparam int unsigned L_SHIFT = $clog2(CFG.NUM_LANES);
  localparam int unsigned OWN_REJ = 0;  // rejected descriptor
  localparam int unsigned OWN_WR = 1;  // completion write answered with an error
  localparam int unsigned OWN_SW = 2;  // software abort
  localparam int unsigned OWN_FIFO = 3;  // job FIFO parity

  // ------------------------------------------------------------ state
  cp_cst_t                fr_r;  // front command
  cp_cst_t                fr_nxt;
  cp_cst_t                bk_r;  // back command
  cp_cst_t                bk_nxt;
  cp_cst_t                fr_cap;  // fr_r with this cycle's front event captured
  cp_cst_t                bk_cap;  // bk_r with this cycle's back event captured
  logic                   aborted_r;  // front command: record status ABORTED
  logic      [       7:0] nz_in_r;
  logic      [       7:0] vpp_poison_in_r;
  logic                   ld_done_r;
  logic                   st_done_r;
  dma_done_t              ld_res_r;
  dma_done_t              st_res_r;
  logic                   dma_cmd_r;  // the command is a DMA command (its poison counts)
  err_evt_t  [ERR_IN-1:0] err_in_r;
  logic                   acc_drn_r;
  logic                   sw_abort_r;
  logic                   fifo_par_r;
  logic                   fifo_par_bk_r;
  logic      [ERR_IN-1:0] in_cmd;  // unit report that belongs to a command in flight
  logic      [ERR_IN-1:0] to_back;  // ... to the back command
  logic      [ERR_IN-1:0] fr_sel;  // unit report with a class, the front command's
  logic      [ERR_IN-1:0] bk_sel;  // ... the back command's
  logic      [      31:0] dma_poison;  // poisoned lanes of a DMA command's task
  /* verilator lint_off UNUSEDSIGNAL */  // the capture uses the rest (ri_cp_ev)
  cp_ev_t                 ev;  // this cycle's events of the front command
  cp_ev_t                 bev;  // ... of the back command
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------ event inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_in_r      <= '0;
      acc_drn_r     <= 1'b0;
      sw_abort_r    <= 1'b0;
      fifo_par_r    <= 1'b0;
      fifo_par_bk_r <= 1'b0;
      ld_done_r     <= 1'b0;
      st_done_r     <= 1'b0;
    end else begin
      err_in_r      <= i_err;
      acc_drn_r     <= i_acc_err_drain;
      sw_abort_r    <= i_sw_abort && i_active;
      fifo_par_r    <= i_fifo_par && i_active;
      fifo_par_bk_r <= i_fifo_par_back && i_bk_v;
      ld_done_r     <= i_ld_done && i_active;
      st_done_r     <= i_st_done && i_active;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ld_done) begin
      ld_res_r <= i_ld_result;
    end
    if (i_st_done) begin
      st_res_r <= i_st_result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nz_in_r         <= '0;
      vpp_poison_in_r <= '0;
    end else begin
      nz_in_r         <= i_nz_slots;
      vpp_poison_in_r <= i_vpp_poison;
    end
  end

  // Kind of the front command, taken with it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dma_cmd_r <= 1'b0;
    end else if (i_fresh) begin
      dma_cmd_r <= (i_cmd.kind == CMD_DMA);
    end
  end

  // ------------------------------------------------------------ report sorting
  // Unit reports are registered once; the command processor's own report (index ERRI_CP)
  // is not taken back, its events enter here directly. The lowest index is first.
  // The scrubber reads on its own (source SRC_SCRUB), and a TIMEOUT of the fetch or
  // record ID concerns a descriptor or a record, not the executing command: these reach
  // the error log only. So do parity reports of the DMA engine's descriptor-fetch buffer
  // (their descriptor is rejected through its poisoned or failed beats). A fatal class
  // is fatal from any source.
  logic [ERR_IN-1:0] to_fetch;  // TIMEOUT of the descriptor-fetch ID
  logic [ERR_IN-1:0] to_rec;  // TIMEOUT of the completion-record ID
  logic [ERR_IN-1:0] fetch_fifo;  // parity report of the DMA's descriptor-fetch buffer

  always_comb begin
    for (int k = 0; k < ERR_IN; k++) begin
      logic to;
      to = err_in_r[k].valid && err_in_r[k].cls == ERR_TIMEOUT && err_in_r[k].src == SRC_AXI;
      to_fetch[k] = to && (err_in_r[k].info[4+:AXI_IDW] == AXI_ID_FETCH);
      to_rec[k] = to && (err_in_r[k].info[4+:AXI_IDW] == AXI_ID_CPL);
      fetch_fifo[k] = err_in_r[k].valid && (k == ERRI_DMA) &&
                      (err_in_r[k].cls == ERR_FIFO_DATA || err_in_r[k].cls == ERR_FIFO_CTRL) &&
                      (err_in_r[k].info[FIFO_ID_W-1:0] == FID_DMA_FETCH);
      in_cmd[k]   = (k != ERRI_CP) && err_in_r[k].valid && (err_in_r[k].src != SRC_SCRUB) &&
                    !to_fetch[k] && !to_rec[k] && !fetch_fifo[k];
    end
  end

  assign o_fetch_to = to_fetch[ERRI_DMA];
  assign o_rec_to   = to_rec[ERRI_DMA];

  // With a back command in flight, the post-processor serves only its jobs: reports of
  // the post-processor, of the accumulator's drain path and of the scratchpad's
  // post-processor ports are the back command's; every other report is the front's.
  always_comb begin
    logic [SPM_INFO_PORT_W-1:0] port;
    port = err_in_r[ERRI_SPM].info[SPM_INFO_PORT_LSB+:SPM_INFO_PORT_W];
    to_back = '0;
    to_back[ERRI_VPP] = 1'b1;
    to_back[ERRI_ACC] = acc_drn_r;
    to_back[ERRI_SPM] = (port == SPM_INFO_PORT_W'(SPM_P_VPP_RD)) ||
                        (port == SPM_INFO_PORT_W'(SPM_P_VPP_WR));
    to_back = i_bk_v ? (to_back & in_cmd) : '0;
    for (int k = 0; k < ERR_IN; k++) begin
      fr_sel[k] = in_cmd[k] && (err_in_r[k].cls != ERR_NONE) && !to_back[k];
      bk_sel[k] = in_cmd[k] && (err_in_r[k].cls != ERR_NONE) && to_back[k];
    end
  end

  // The sequencer makes the fatal decision on the registered reports.
  always_comb begin
    for (int k = 0; k < ERR_IN; k++) begin
      o_rpt_v[k]   = err_in_r[k].valid;
      o_rpt_cls[k] = err_in_r[k].cls;
    end
  end

  // ------------------------------------------------------------ event capture
  // Both DMA ports may report in one cycle in band streaming; both are classified. The
  // back command has no DMA task (it is a resident compute command).
  ri_cp_ev u_fr_ev (
      .i_sw     (sw_abort_r),
      .i_fifo   (fifo_par_r),
      .i_st_v   (st_done_r && st_res_r.err_cls != ERR_NONE),
      .i_st_cls (st_res_r.err_cls),
      .i_st_addr(st_res_r.err_addr),
      .i_ld_v   (ld_done_r && ld_res_r.err_cls != ERR_NONE),
      .i_ld_cls (ld_res_r.err_cls),
      .i_ld_addr(ld_res_r.err_addr),
      .i_err    (err_in_r),
      .i_sel    (fr_sel),
      .i_pol    (i_err_policy),
      .i_st     (fr_r),
      .o_ev     (ev),
      .o_cap    (fr_cap)
  );

  ri_cp_ev u_bk_ev (
      .i_sw     (sw_abort_r && i_bk_v),
      .i_fifo   (fifo_par_bk_r),
      .i_st_v   (1'b0),
      .i_st_cls (ERR_NONE),
      .i_st_addr('0),
      .i_ld_v   (1'b0),
      .i_ld_cls (ERR_NONE),
      .i_ld_addr('0),
      .i_err    (err_in_r),
      .i_sel    (bk_sel),
      .i_pol    (i_err_policy),
      .i_st     (bk_r),
      .o_ev     (bev),
      .o_cap    (bk_cap)
  );

  // ------------------------------------------------------------ per-command state
  // A DMA command's task counts its poisoned lanes; the band tasks of a compute command
  // do not (the post-processor's count covers what the command wrote). While a back
  // command is in flight the post-processor's count is the back command's.
  always_comb begin
    dma_poison = '0;
    if (dma_cmd_r && ld_done_r) begin
      dma_poison = ld_res_r.poison_count;
    end else if (dma_cmd_r && st_done_r) begin
      dma_poison = st_res_r.poison_count;
    end
  end

  // Front command: captured error, abort and data flags, counts.
  always_comb begin
    fr_nxt = fr_r;
    if (i_active) begin
      fr_nxt         = fr_cap;
      fr_nxt.cycles  = fr_r.cycles + 32'd1;
      fr_nxt.nz_macs = fr_r.nz_macs + (64'(nz_in_r) << L_SHIFT);
      fr_nxt.poison  = fr_r.poison + (i_bk_v ? 32'd0 : 32'(vpp_poison_in_r)) + dma_poison;
    end else if (i_in_rec && !i_fr_push) begin
      fr_nxt.cycles = fr_r.cycles + 32'd1;
    end
    // A dispatch from the queue starts a new record; a front command that runs again
    // after a back abort keeps its captured error and data flag, its counts restart.
    if (i_fresh) begin
      fr_nxt.tag       = i_cmd.tag;
      fr_nxt.irq_en    = i_cmd.irq_en;
      fr_nxt.cap_valid = (i_cmd.kind == CMD_REJECT);
      fr_nxt.cap_cls   = i_cmd.err_cls;
      fr_nxt.cap_info  = i_cmd.err_info;
      fr_nxt.cap_addr  = i_desc_addr;
      fr_nxt.data_err  = 1'b0;
    end
    if (i_restart) begin
      fr_nxt.abort_req = 1'b0;
      fr_nxt.cycles    = 32'd1;
      fr_nxt.nz_macs   = '0;
      fr_nxt.poison    = '0;
    end
  end

  // Back command: at the overlapped dispatch it takes the front command's state of this
  // cycle (no event is classified in that cycle), then its own events and counts.
  always_comb begin
    bk_nxt = bk_r;
    if (i_ovl) begin
      bk_nxt         = fr_r;
      bk_nxt.cycles  = fr_r.cycles + 32'd1;
      bk_nxt.nz_macs = fr_r.nz_macs + (64'(nz_in_r) << L_SHIFT);
      bk_nxt.poison  = fr_r.poison + 32'(vpp_poison_in_r) + dma_poison;
    end else if (i_bk_v) begin
      if (!i_in_rec) begin
        bk_nxt = bk_cap;
      end
      bk_nxt.cycles = bk_r.cycles + 32'd1;
      bk_nxt.poison = bk_r.poison + 32'(vpp_poison_in_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fr_r      <= '0;
      bk_r      <= '0;
      aborted_r <= 1'b0;
    end else begin
      fr_r <= fr_nxt;
      bk_r <= bk_nxt;
      if (i_fresh) begin
        aborted_r <= (i_cmd.kind == CMD_REJECT);
      end else if (i_dispatch) begin
        aborted_r <= 1'b0;
      end else if (i_active && ev.aborts) begin
        aborted_r <= 1'b1;
      end
    end
  end

  assign o_ev_any     = ev.any;
  assign o_bev_any    = bev.any;
  assign o_bev_aborts = bev.aborts;
  assign o_fr_abort   = fr_r.abort_req;
  assign o_bk_abort   = bk_r.abort_req;
  assign o_cur_tag    = fr_r.tag;

  // ------------------------------------------------------------ own error reports
  // One pulse per kind; ri_cp_err sends them one per cycle without losing any. A job
  // FIFO parity error of either command is one report.
  always_comb begin
    o_own_evt = '0;
    for (int s = 0; s < OWN_N; s++) begin
      o_own_evt[s].src = SRC_CP;
    end
    o_own_evt[OWN_REJ].valid  = i_rej;
    o_own_evt[OWN_REJ].cls    = i_cmd.err_cls;
    o_own_evt[OWN_REJ].info   = i_cmd.err_info;
    o_own_evt[OWN_REJ].addr   = i_desc_addr;
    o_own_evt[OWN_WR].valid   = i_rec_bus_err;
    o_own_evt[OWN_WR].cls     = ERR_WR_BUS;
    o_own_evt[OWN_WR].addr    = i_rec_addr;
    o_own_evt[OWN_SW].valid   = sw_abort_r;
    o_own_evt[OWN_SW].cls     = ERR_SW_ABORT;
    o_own_evt[OWN_FIFO].valid = fifo_par_r || fifo_par_bk_r;
    o_own_evt[OWN_FIFO].cls   = ERR_FIFO_CTRL;
  end

  // ------------------------------------------------------------ record
  // While a back command is in flight only its record can be handed over.
  always_comb begin
    cp_cst_t c;
    logic    ab;
    c                  = i_bk_v ? bk_r : fr_r;
    ab                 = i_bk_v ? c.abort_req : aborted_r;
    o_rec              = '0;
    o_rec.tag          = c.tag;
    o_rec.status       = ab ? CPL_ABORTED : (c.data_err || c.poison != '0) ? CPL_POISONED : CPL_OK;
    o_rec.err_class    = c.cap_valid ? 8'(c.cap_cls) : 8'd0;
    o_rec.err_info     = c.cap_valid ? c.cap_info : 32'd0;
    o_rec.err_addr_lo  = c.cap_valid ? c.cap_addr[31:0] : 32'd0;
    o_rec.err_addr_hi  = c.cap_valid ? c.cap_addr[AXI_AW-1:32] : 8'd0;
    o_rec.desc_index   = i_exec_idx;
    o_rec.poison_count = c.poison;
    o_rec.cycles       = c.cycles;
    o_rec.nz_macs_hi   = c.nz_macs[63:32];
    o_rec.nz_macs_lo   = c.nz_macs[31:0];
    o_rec_irq_en       = c.irq_en;
    o_rec_aborted      = ab;
  end

  // ------------------------------------------------------------ elaboration checks
  if ((1 << L_SHIFT) != CFG.NUM_LANES) begin : g_bad_lanes
    $error("ri_cp_rec: NUM_LANES must be a power of two (MAC count is a shift)");
  end
  if (OWN_N != 4) begin : g_bad_kinds
    $error("ri_cp_rec: four own report kinds are defined");
  end
  if (SPM_PORTS + 1 > (1 << SPM_INFO_PORT_W)) begin : g_bad_port_w
    $error("ri_cp_rec: the scratchpad report's port field is too narrow");
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  // Reports that belong to no command (scrubber, fetch and record TIMEOUTs) raise no
  // event for either command.
  a_no_cmd_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_cmd == '0 && !sw_abort_r && !fifo_par_r && !fifo_par_bk_r && !ld_done_r && !st_done_r |->
      !ev.any && !ev.aborts && !ev.data && !bev.any)
  else $error("ri_cp_rec: an event without a command report was classified");
  a_back_only_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bk_v |-> !bev.any);
  // A report goes to one command at most.
  a_sel_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fr_sel & bk_sel) == '0);
  c_back_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bk_v && bev.aborts);
`endif

endmodule
