// ri_ras_top: APB4 subordinate (APB clock), request/acknowledge CDC of one access at a
// time to the core-domain register file, first-error capture, corrected-error counters,
// injection controls, performance counters and the three level interrupts (core clock).
// An access while the core domain is in reset completes with PSLVERR.
// CDC: a request ri_hs_cdc (APB to core: address, direction, data, strobes) and a
// response ri_hs_cdc (core to APB: read data, error). Either reset starts a link reset of
// both CDCs, run by a handshake of a two-bit code between an APB-side state machine and
// the core side (reset section below): the destination side of each CDC enters reset
// before its source side, and the APB front end issues accesses only on an up link, so
// no access taken before a reset answers a transfer after it. The register values are
// kept across an APB reset. A reset of one domain reaches the other domain's logic only
// through flops of that domain (ri_reset_cross, ri_sync).
// Latency: APB setup to PREADY about 4-6 APB cycles at a 4:1 core:APB clock ratio, more
// while a link reset runs (about 10 APB cycles at 4:1 after the APB reset is released).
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
    // The core reset also feeds ri_reset_cross on the APB clock, whose capture flops take
    // it asynchronously so that a reset pulse no APB clock edge sees is still caught.
    input  logic                    i_rst_n,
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

  // ------------------------------------------------------------ resets and link reset
  // Link reset: both CDCs are reset by a handshake of a two-bit code. The APB side sends
  // its state (lnk_state_r, lnk_state_e: UP 00, ENTER 01, HOLD 11, LEAVE 10) to the core
  // side through a two-flop ri_sync (lnk_code_c); the core side is in link reset while
  // bit 0 of what it sees is set (lnk_rst_c) and echoes what it sees one core edge later
  // (lnk_echo_c_r), so an echo means the core-side flops have taken that code. The echo
  // returns through a two-flop ri_sync (lnk_echo_p). ENTER, HOLD and LEAVE end only on the
  // echo of their own code, so every echo acted on answers the current state: each state
  // is entered while the echo still shows the code before it, so the echo shows the new
  // code only once the core side has seen it. The two exceptions: UP goes to ENTER without
  // an echo (the echo then shows 10 or 00, not 01), and the jump to ENTER while both
  // resets are low (below), after which an echo of 01 can show at once only if the core
  // side has seen nothing but 01 and 11 since it first saw 01, so it is in link reset.
  //   The code changes one bit at a time, so the core side sees no code that was not
  // sent, except in the jump to ENTER: from LEAVE both bits change, and the core side may
  // see 00 or 11 in between, which leave its link reset as it was (out) or put it in
  // reset (as ENTER does); echoes of those are not 01, so ENTER ignores them.
  //   Order, request CDC (APB to core): its core (destination) side is reset from the
  //   first core edge that sees bit 0; its APB (source) side in HOLD and LEAVE (bit 1),
  //   entered from ENTER only on the echo of 01, so the source toggle is cleared while the
  //   destination is in reset; LEAVE is sent only on the echo of 11, so the cleared toggle
  //   is stable for a handshake round trip before the destination leaves reset. The source
  //   leaves reset in UP, after the echo of 10, or in a jump to ENTER, with a cleared
  //   toggle that is given nothing before UP.
  //   Order, response CDC (core to APB): its APB (destination) side is in reset in every
  //   state but UP, which is entered only on the echo of 10 after a pass through ENTER's
  //   echo, so the core (source) side is reset, and released, while the APB side is in
  //   reset; the response toggle is then zero, because no access can have been issued.
  //   Register file: its access path (i_acc_en) is closed while lnk_rst_c is high, the
  //   same core-domain flop that resets both core sides, so the access state is cleared
  //   for the whole window in which the response CDC's core side is in reset and no access
  //   is taken in it. During a core reset and after it the path stays closed (core_hold_r)
  //   until a link reset has reached the core side after the core reset started: the core
  //   reset starts one (core_rst_p_n), and an access issued before the APB side saw the
  //   core reset is dropped by it, never executed.
  //   Triggers: the APB reset (through ri_sync, so the state flops change together) and
  //   the core reset seen on the APB clock (ri_reset_cross: caught asynchronously, then two
  //   flops). While one of them is low the state goes from UP to ENTER and stays in HOLD,
  //   and LEAVE returns to HOLD on its echo (also for a reset that was over by then,
  //   lnk_again_r); HOLD goes to LEAVE on its echo once both are high. While both are low the state is ENTER whatever
  //   it was: the synchronous reset of the state flops, decoded from APB-domain flops only;
  //   the echoes above make it safe from any state. At power-up the state, code and echo
  //   flops start unknown; they are defined once both resets have been low together for
  //   one round trip of the code (up to five APB and four core cycles, integration guide,
  //   Reset).
  //   No unreset register of one domain is enabled from the other domain's reset except
  //   through flops of its own domain; the only asynchronous use of a reset is the capture
  //   flops of ri_reset_sync inside ri_reset_cross.
  localparam int unsigned LNK_W = $bits(lnk_state_e);

  logic                   core_rst_p_n;  // core reset as an APB-domain level (clean edges)
  logic                   apb_rst_s_n;  // APB reset through two APB flops (clean edges)
  logic                   core_alive;  // core out of reset, APB domain
  logic                   lnk_hold;  // a reset is low: keep or start a link reset
  logic                   lnk_both;  // both resets low
  lnk_state_e             lnk_state_r;  // APB-side state, also the code sent
  lnk_state_e             lnk_state_nxt;
  logic       [LNK_W-1:0] lnk_echo_p;  // core side's echo, APB domain
  logic                   lnk_echoed;  // the echo equals the current state
  logic                   lnk_again_r;  // a reset was low since HOLD was last entered
  logic                   lnk_up;  // the APB front end may issue
  logic                   req_p_rst_n;  // APB (source) side of the request CDC
  logic                   rsp_p_rst_n;  // APB (destination) side of the response CDC
  logic       [LNK_W-1:0] lnk_code_c;  // code as seen by the core side
  logic                   lnk_rst_c;  // core side in link reset
  logic       [LNK_W-1:0] lnk_echo_c_r;  // echo: the core-side flops have taken this code
  logic                   core_rst_q_r;  // i_rst_n one core edge earlier
  logic                   core_hold_r;  // core reset seen, no link reset since
  logic                   acc_en;  // register file access path open
  logic                   cdc_c_rst_n;  // core side of both CDCs

  ri_reset_cross u_core_rst_p (
      .i_clk    (i_pclk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .o_rst_n  (core_rst_p_n)
  );

  // Synchronizers of levels: no reset of their own, each follows its input within two
  // edges of its clock. The codes change one bit at a time (see above).
  ri_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_apb_rst_s (
      .i_clk  (i_pclk),
      .i_rst_n(1'b1),
      .i_d    (i_presetn),
      .o_q    (apb_rst_s_n)
  );

  ri_sync #(
      .WIDTH (LNK_W),
      .STAGES(2)
  ) u_lnk_echo_p (
      .i_clk  (i_pclk),
      .i_rst_n(1'b1),
      .i_d    (lnk_echo_c_r),
      .o_q    (lnk_echo_p)
  );

  ri_sync #(
      .WIDTH (LNK_W),
      .STAGES(2)
  ) u_lnk_code_c (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_d    (lnk_state_r),
      .o_q    (lnk_code_c)
  );

  assign core_alive = core_rst_p_n;
  assign lnk_hold   = !apb_rst_s_n || !core_rst_p_n;
  assign lnk_both   = !apb_rst_s_n && !core_rst_p_n;
  assign lnk_echoed = (lnk_echo_p == lnk_state_r);

  // APB side of the link reset.
  always_comb begin
    lnk_state_nxt = lnk_state_r;
    if (lnk_both) begin
      lnk_state_nxt = LNK_ENTER;
    end else begin
      unique case (lnk_state_r)
        LNK_UP: begin
          if (lnk_hold) begin
            lnk_state_nxt = LNK_ENTER;
          end
        end
        LNK_ENTER: begin
          if (lnk_echoed) begin
            lnk_state_nxt = LNK_HOLD;
          end
        end
        LNK_HOLD: begin
          if (lnk_echoed && !lnk_hold) begin
            lnk_state_nxt = LNK_LEAVE;
          end
        end
        LNK_LEAVE: begin
          if (lnk_echoed) begin
            lnk_state_nxt = (lnk_hold || lnk_again_r) ? LNK_HOLD : LNK_UP;
          end
        end
        default: lnk_state_nxt = LNK_ENTER;
      endcase
    end
  end

  // No reset input: lnk_both is the synchronous reset of the state (see above); an APB
  // reset alone must not reset it, or a code could change before its echo.
  always_ff @(posedge i_pclk) begin
    lnk_state_r <= lnk_state_nxt;
  end

  // A reset seen in LEAVE, even one over before LEAVE's echo, sends LEAVE back to HOLD.
  // No reset input: set while a reset is low (so also at power-up), cleared entering HOLD.
  always_ff @(posedge i_pclk) begin
    lnk_again_r <= (lnk_state_nxt != LNK_HOLD) && (lnk_again_r || lnk_hold);
  end

  assign lnk_up      = (lnk_state_r == LNK_UP) && apb_rst_s_n;
  assign req_p_rst_n = !lnk_state_r[1];
  assign rsp_p_rst_n = lnk_up;

  // Core side of the link reset. lnk_echo_c_r follows lnk_code_c; like the synchronizer
  // it has no reset (a core reset must not answer for a link reset it has not taken).
  assign lnk_rst_c   = lnk_code_c[0];

  always_ff @(posedge i_clk) begin
    lnk_echo_c_r <= lnk_code_c;
  end

  // core_hold_r: set at the first edge of a core reset, cleared by a link reset, the
  // clear first. A link reset seen after the core reset started, also while it is still
  // low, reset both CDCs' core sides after it, which is what the hold waits for (with a
  // core clock much slower than the APB clock the core side can leave the link reset
  // before its own reset is released). The access path is closed during the core reset.
  always_ff @(posedge i_clk) begin
    core_rst_q_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (lnk_rst_c) begin
      core_hold_r <= 1'b0;
    end else if (!i_rst_n && core_rst_q_r) begin
      core_hold_r <= 1'b1;
    end
  end

  assign acc_en      = i_rst_n && !lnk_rst_c && !core_hold_r;
  assign cdc_c_rst_n = !lnk_rst_c;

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
      .i_link_up   (lnk_up),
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
      .i_src_rst_n(req_p_rst_n),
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
      .i_dst_rst_n(rsp_p_rst_n),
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
      .i_acc_en     (acc_en),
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
  a_irq_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_irq_done, o_irq_ce, o_irq_fatal}
  ))
  else $error("ri_ras_top: interrupt unknown");

  // Link reset handshake: ENTER, HOLD and LEAVE end only on their echo, and the code
  // changes one bit at a time, except the jump to ENTER while both resets are low.
  a_lnk_echo :
  assert property (@(posedge i_pclk) disable iff (!i_presetn)
    (lnk_state_nxt != lnk_state_r) && (lnk_state_r != LNK_UP) |-> lnk_echoed || lnk_both)
  else $error("ri_ras_top: link code changed before the core side echoed it");
  a_lnk_gray :
  assert property (@(posedge i_pclk) disable iff (!i_presetn) !lnk_both |-> $countones(
      lnk_state_nxt ^ lnk_state_r
  ) <= 1)
  else $error("ri_ras_top: link code changed in more than one bit");
  // When the link comes up both CDCs are empty (toggles sampled across the crossing).
  a_lnk_up_empty :
  assert property (@(posedge i_pclk) disable iff (!i_presetn)
    (lnk_state_nxt == LNK_UP) && (lnk_state_r != LNK_UP) |->
      (u_req_cdc.req_tgl_r == u_req_cdc.ack_tgl_r) &&
      (u_rsp_cdc.req_tgl_r == u_rsp_cdc.ack_tgl_r))
  else $error("ri_ras_top: link up with a word in a CDC");

  // No APB transfer hangs while the core clock runs. The wait is counted in rounds: an
  // APB edge counts when at least one core edge came since the previous counted APB edge,
  // so each round gives both clocks an edge whatever their ratio, and a stopped core clock
  // (or APB clock) adds nothing. A transfer needs about 15 rounds (APB front end, two
  // two-flop synchronizers each way, register file); one that starts while a link reset
  // runs needs up to about 25 more (two handshake round trips, the release of the
  // synchronized resets). The bound is far above both.
  localparam int unsigned NO_HANG_ROUNDS = 96;
  int unsigned core_edges;  // core clock edges, free running
  int unsigned core_edges_seen;  // core_edges at the previous APB edge
  int unsigned wait_rounds;  // rounds the current transfer has waited

  always_ff @(posedge i_clk) begin
    core_edges <= core_edges + 1;
  end

  always_ff @(posedge i_pclk) begin
    core_edges_seen <= core_edges;
    if (!i_psel || o_pready) begin
      wait_rounds <= 0;
    end else if (core_edges != core_edges_seen) begin
      wait_rounds <= wait_rounds + 1;
    end
  end

  a_apb_no_hang :
  assert property (@(posedge i_pclk) disable iff (!i_presetn) wait_rounds <= NO_HANG_ROUNDS)
  else $error("ri_ras_top: APB transfer did not complete");
`endif

endmodule
