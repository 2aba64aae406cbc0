// ri_cp_exec: execution and abort sequencer. Dispatches one checked command at a time in
// queue order: a DMA command as one DMA task on the port of its direction (waits for that
// port's done), a compute command as the band sequencer and loop nest with o_layer and
// o_stream held (waits for the band sequencer's done), a rejected command straight to its
// record. Captures the first error of the command (unit reports, the load port's result,
// the store port's, own events), aborts on command-class errors, policy-selected data
// errors and software abort: pulse o_flush, hold o_dma_abort until i_dma_idle (both ports
// drained), wait for every compute unit to be idle. Counts cycles, non-zero MAC slots and
// poisoned lanes (a DMA command's task counts, band tasks do not), then hands the record
// to the writer (o_rec_push, taken in that cycle) and dispatches the next command. Fatal
// errors (descriptor queue parity, hung drain or client wait, fatal unit reports) stop
// everything. Reports of the scrubber and TIMEOUTs of the fetch and record IDs belong to
// no command: they are not classified for the executing one (ri_cp_err watches the
// responses those two IDs still owe). Own events leave as one pulse per kind for ri_cp_err.
// Latency: dispatch to DMA task valid or nest start 1-2 cycles; last idle to record
// hand-over 1 cycle; hand-over to the next dispatch 1 cycle.
module ri_cp_exec
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    parameter int unsigned OWN_N = 4  // own report kinds: OWN_REJ, OWN_WR, OWN_SW, OWN_FIFO
) (
    input logic i_clk,
    input logic i_rst_n,
    // register file
    /* verilator lint_off UNUSEDSIGNAL */  // fetch, scrub and injection fields are for others
    input csr_t i_csr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // doorbell and err_clear are not needed here
    input csr_pulse_t i_csr_pulse,
    /* verilator lint_on UNUSEDSIGNAL */
    // checked command
    input logic i_cmd_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // wait_prev: every command waits in this version
    input cp_cmd_t i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_cmd_take,
    // fatal and command errors of the other submodules
    input logic i_dq_parity,  // pulse: descriptor queue parity error
    input logic i_fifo_par,  // pulse: job FIFO parity error
    input logic i_rec_bus_err,  // pulse: completion write answered with error
    input logic [AXI_AW-1:0] i_rec_addr,  // address of that completion write
    // DMA task of a DMA command, offered on the port of its direction
    output logic o_ld_task_valid,
    input logic i_ld_task_ready,
    output logic o_st_task_valid,
    input logic i_st_task_ready,
    output dma_task_t o_dma_task,
    // done pulses and results of both DMA ports (DMA commands and band tasks)
    input logic i_ld_done,
    input dma_done_t i_ld_result,
    input logic i_st_done,
    input dma_done_t i_st_result,
    output logic o_dma_abort,
    input logic i_dma_idle,
    // compute command
    output layer_t o_layer,
    output logic o_layer_valid,
    output cp_stream_t o_stream,
    output logic [31:0] o_pix_total,
    output logic o_nest_start,  // starts the band sequencer and the loop nest
    input logic i_cmp_done,  // band sequencer: every band of the command done
    output logic o_flush,
    output logic o_halt,  // fatal: nothing new is issued
    output logic o_nest_halt,  // abort or fatal: push no new job
    input logic i_compute_idle,  // every compute unit idle
    // statistics
    input logic [7:0] i_nz_slots,
    input logic [7:0] i_vpp_poison,
    // errors
    input err_evt_t [ERR_IN-1:0] i_err,
    input logic i_hung,  // abort drain of the DMA engine past its limit
    input logic i_client_hung,  // fetch or record response wait past its limit
    output err_evt_t o_fatal_evt,  // own fatal report (pulse)
    output err_evt_t [OWN_N-1:0] o_own_evt,  // own reports by kind (pulses)
    output logic o_fetch_to,  // a fetch-ID TIMEOUT report is in the input register
    output logic o_rec_to,  // a record-ID TIMEOUT report is in the input register
    // completion record hand-over (o_rec_push only while i_rec_ready)
    output logic o_rec_push,
    input logic i_rec_ready,
    output cpl_rec_t o_rec,
    output logic o_rec_irq_en,
    output logic o_rec_aborted,
    // status
    output logic o_busy,
    output logic o_stopped,
    output logic o_fatal,
    output logic o_evt_fatal,
    output logic [15:0] o_cur_tag
);

  localparam int unsigned L_SHIFT = $clog2(CFG.NUM_LANES);
  localparam int unsigned SETTLE_CYC = 2;  // error report pipeline depth
  localparam int unsigned FLUSH_CYC = 2;  // cycles after o_flush before idles are trusted
  localparam int unsigned SLOT_SHIFT = $clog2(DESC_BYTES);
  localparam int unsigned OWN_REJ = 0;  // rejected descriptor
  localparam int unsigned OWN_WR = 1;  // completion write answered with an error
  localparam int unsigned OWN_SW = 2;  // software abort
  localparam int unsigned OWN_FIFO = 3;  // job FIFO parity

  typedef enum logic [3:0] {
    EX_IDLE,       // wait for a checked command
    EX_DMA_REQ,    // offer the DMA task
    EX_DMA_WAIT,   // wait for the DMA task to finish
    EX_CMP_START,  // layer registered: start the loop nest
    EX_CMP_RUN,    // loop nest running
    EX_SETTLE,     // work done: let error reports in flight arrive
    EX_ABORT,      // flush pulsed, DMA abort held: wait FLUSH_CYC
    EX_DRAIN,      // wait for DMA and compute idle
    EX_REC,        // hand the completion record to the writer
    EX_FATAL       // fatal error: stop until reset
  } ex_state_e;

  // ------------------------------------------------------------ state
  ex_state_e              state_r;
  ex_state_e              state_nxt;
  logic      [       1:0] wait_r;  // settle / flush cycle counter
  logic      [      31:0] drain_cnt_r;
  logic                   stopped_r;
  logic                   fatal_r;
  logic                   fatal_set;
  logic      [       3:0] fatal_cls;
  logic      [      15:0] exec_idx_r;  // ring index of the current command
  logic                   aborted_r;
  logic                   abort_req_r;  // an abortable error was seen
  logic                   data_err_r;  // a data error without its policy bit was seen
  logic                   cap_valid_r;
  logic      [       3:0] cap_cls_r;
  logic      [      31:0] cap_info_r;
  logic      [AXI_AW-1:0] cap_addr_r;
  logic      [      15:0] tag_r;
  logic                   irq_en_r;
  logic      [      31:0] cycles_r;
  logic      [      63:0] nz_macs_r;
  logic      [      31:0] poison_r;
  logic      [       7:0] nz_in_r;
  logic      [       7:0] vpp_poison_in_r;
  logic                   ld_done_r;
  logic                   st_done_r;
  dma_done_t              ld_res_r;
  dma_done_t              st_res_r;
  logic                   dma_cmd_r;  // the command is a DMA command (its poison counts)
  logic                   ld_task_valid_r;
  logic                   st_task_valid_r;
  logic                   dma_abort_r;
  logic                   layer_valid_r;
  logic                   flush_r;
  err_evt_t  [ERR_IN-1:0] err_in_r;
  logic                   sw_abort_r;
  logic                   fifo_par_r;
  logic      [ERR_IN-1:0] in_cmd;  // unit report that belongs to the executing command

  logic      [       1:0] wait_nxt;
  logic      [      31:0] drain_cnt_nxt;
  logic                   fatal_nxt;
  logic      [      15:0] exec_idx_nxt;
  logic                   stopped_nxt;
  logic                   ld_task_valid_nxt;
  logic                   st_task_valid_nxt;
  logic                   task_dir;  // direction of the DMA command's task
  logic                   dma_ready;  // its port is ready
  logic                   dma_done;  // its port's done pulse
  logic      [      31:0] dma_poison;  // poisoned lanes of a DMA command's task
  logic                   dma_abort_nxt;
  logic                   flush_nxt;
  logic                   layer_valid_nxt;
  logic                   dispatch;
  logic                   active;  // a command is between dispatch and record
  logic      [AXI_AW-1:0] desc_addr;
  logic                   ev_any;
  logic                   ev_abort;
  logic                   ev_data;
  logic                   ev_fatal;
  logic      [       3:0] ev_cls;
  logic      [      31:0] ev_info;
  logic      [AXI_AW-1:0] ev_addr;
  logic                   drain_timeout;

  // ------------------------------------------------------------ error classes
  function automatic logic cls_is_data(input logic [3:0] c);
    return c == ERR_RD_BUS || c == ERR_RPOISON || c == ERR_SPM_UE || c == ERR_ACC_UE ||
           c == ERR_FIFO_DATA;
  endfunction
  function automatic logic cls_is_cmd(input logic [3:0] c);
    return c == ERR_DESC || c == ERR_FORMAT || c == ERR_WR_BUS || c == ERR_TIMEOUT ||
           c == ERR_FIFO_CTRL || c == ERR_SW_ABORT;
  endfunction
  function automatic logic cls_is_fatal(input logic [3:0] c);
    return c == ERR_DQ_PARITY || c == ERR_CTRL_PAR || c == ERR_HUNG;
  endfunction
  function automatic logic cls_policy(input logic [3:0] c, input logic [POL_W-1:0] p);
    logic r;
    case (c)
      ERR_RD_BUS:    r = p[POL_RD_BUS];
      ERR_RPOISON:   r = p[POL_RPOISON];
      ERR_SPM_UE:    r = p[POL_SPM_UE];
      ERR_ACC_UE:    r = p[POL_ACC_UE];
      ERR_FIFO_DATA: r = p[POL_FIFO_DATA];
      default:       r = 1'b0;
    endcase
    return r;
  endfunction
  // Command errors, and data errors whose policy bit is set, abort the command.
  function automatic logic cls_aborts(input logic [3:0] c, input logic [POL_W-1:0] p);
    return cls_is_cmd(c) || (cls_is_data(c) && cls_policy(c, p));
  endfunction

  // ------------------------------------------------------------ dispatch
  assign dispatch   = (state_r == EX_IDLE) && i_cmd_valid && i_csr.enable && !stopped_r &&
                      !fatal_r && !fatal_set;
  assign o_cmd_take = dispatch;
  assign active = (state_r != EX_IDLE) && (state_r != EX_REC) && (state_r != EX_FATAL);

  // A DMA command uses the port of its direction only.
  assign task_dir = dispatch ? i_cmd.dma.dir : o_dma_task.dir;
  assign dma_ready = o_dma_task.dir ? i_st_task_ready : i_ld_task_ready;
  assign dma_done = o_dma_task.dir ? i_st_done : i_ld_done;

  always_comb begin
    logic [15:0] slot_mask;
    slot_mask = 16'((32'd1 << i_csr.ring_log2) - 32'd1);
    desc_addr = {i_csr.ring_base[AXI_AW-1:SLOT_SHIFT], SLOT_SHIFT'(0)} +
                (AXI_AW'(exec_idx_r & slot_mask) << SLOT_SHIFT);
  end

  // ------------------------------------------------------------ error events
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

  always_comb begin
    ev_any   = 1'b0;
    ev_abort = 1'b0;
    ev_data  = 1'b0;
    ev_fatal = 1'b0;
    ev_cls   = ERR_NONE;
    ev_info  = '0;
    ev_addr  = '0;
    if (sw_abort_r) begin
      ev_any   = 1'b1;
      ev_abort = 1'b1;
      ev_cls   = ERR_SW_ABORT;
    end
    if (fifo_par_r) begin
      ev_any   = 1'b1;
      ev_abort = 1'b1;
      ev_cls   = ERR_FIFO_CTRL;
      ev_info  = '0;
      ev_addr  = '0;
    end
    // Both ports may report in one cycle (band streaming): the load's result is taken
    // first, then the store's; both are classified.
    if (st_done_r && st_res_r.err_cls != ERR_NONE) begin
      ev_any   = 1'b1;
      ev_cls   = st_res_r.err_cls;
      ev_info  = '0;
      ev_addr  = st_res_r.err_addr;
      ev_abort = ev_abort || cls_aborts(st_res_r.err_cls, i_csr.err_policy);
      ev_data  = ev_data || cls_is_data(st_res_r.err_cls);
    end
    if (ld_done_r && ld_res_r.err_cls != ERR_NONE) begin
      ev_any   = 1'b1;
      ev_cls   = ld_res_r.err_cls;
      ev_info  = '0;
      ev_addr  = ld_res_r.err_addr;
      ev_abort = ev_abort || cls_aborts(ld_res_r.err_cls, i_csr.err_policy);
      ev_data  = ev_data || cls_is_data(ld_res_r.err_cls);
    end
    for (int k = ERR_IN - 1; k >= 0; k--) begin
      if (in_cmd[k] && err_in_r[k].cls != ERR_NONE) begin
        ev_any  = 1'b1;
        ev_cls  = err_in_r[k].cls;
        ev_info = err_in_r[k].info;
        ev_addr = err_in_r[k].addr;
      end
    end
    for (int k = 0; k < ERR_IN; k++) begin
      if (in_cmd[k]) begin
        if (cls_aborts(err_in_r[k].cls, i_csr.err_policy)) begin
          ev_abort = 1'b1;
        end
        if (cls_is_data(err_in_r[k].cls)) begin
          ev_data = 1'b1;
        end
      end
      if (k != ERRI_CP && err_in_r[k].valid && cls_is_fatal(err_in_r[k].cls)) begin
        ev_fatal = 1'b1;
      end
    end
  end

  always_comb begin
    drain_timeout = (state_r == EX_DRAIN) && (i_csr.drain_limit != '0) &&
                    (drain_cnt_r >= i_csr.drain_limit);
    fatal_set = !fatal_r && (i_dq_parity || i_hung || i_client_hung || ev_fatal || drain_timeout);
    fatal_cls = i_dq_parity ? ERR_DQ_PARITY : ERR_HUNG;
    if (!i_dq_parity && !i_hung && !i_client_hung && !drain_timeout) begin
      fatal_cls = ERR_CTRL_PAR;
    end
  end

  // ------------------------------------------------------------ FSM
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      EX_IDLE: begin
        if (dispatch) begin
          case (i_cmd.kind)
            CMD_DMA:     state_nxt = EX_DMA_REQ;
            CMD_COMPUTE: state_nxt = EX_CMP_START;
            default:     state_nxt = EX_REC;
          endcase
        end
      end
      EX_DMA_REQ: begin
        if (abort_req_r) begin
          state_nxt = EX_ABORT;
        end else if (dma_ready) begin
          state_nxt = EX_DMA_WAIT;
        end
      end
      EX_DMA_WAIT: begin
        if (abort_req_r) begin
          state_nxt = EX_ABORT;
        end else if (dma_done) begin
          state_nxt = EX_SETTLE;
        end
      end
      EX_CMP_START: state_nxt = EX_CMP_RUN;
      EX_CMP_RUN: begin
        if (abort_req_r) begin
          state_nxt = EX_ABORT;
        end else if (i_cmp_done) begin
          state_nxt = EX_SETTLE;
        end
      end
      EX_SETTLE: begin
        if (abort_req_r) begin
          state_nxt = EX_ABORT;
        end else if (wait_r == 2'(SETTLE_CYC - 1)) begin
          state_nxt = EX_REC;
        end
      end
      EX_ABORT:  if (wait_r == 2'(FLUSH_CYC - 1)) state_nxt = EX_DRAIN;
      EX_DRAIN:  if (i_dma_idle && i_compute_idle) state_nxt = EX_REC;
      EX_REC:    if (i_rec_ready) state_nxt = EX_IDLE;
      EX_FATAL:  state_nxt = EX_FATAL;
      default:   state_nxt = EX_IDLE;
    endcase
    if (fatal_set || fatal_r) begin
      state_nxt = EX_FATAL;
    end
  end

  // ------------------------------------------------------------ control next state
  always_comb begin
    wait_nxt      = (state_nxt == state_r) ? wait_r + 2'd1 : 2'd0;
    drain_cnt_nxt = (state_r == EX_DRAIN) ? drain_cnt_r + 32'd1 : 32'd0;
    fatal_nxt     = fatal_r || fatal_set;
    exec_idx_nxt  = o_rec_push ? exec_idx_r + 16'd1 : exec_idx_r;
    stopped_nxt   = stopped_r;
    if (o_rec_push && aborted_r && i_csr.stop_on_error) begin
      stopped_nxt = 1'b1;
    end else if (i_csr_pulse.resume) begin
      stopped_nxt = 1'b0;
    end
  end

  // Handshake and control outputs are registered from the next state.
  always_comb begin
    ld_task_valid_nxt = (state_nxt == EX_DMA_REQ) && !task_dir;
    st_task_valid_nxt = (state_nxt == EX_DMA_REQ) && task_dir;
    // Stop new bursts during an abort drain, and for good after a fatal error.
    dma_abort_nxt = (state_nxt == EX_ABORT) || (state_nxt == EX_DRAIN) || (state_nxt == EX_FATAL);
    flush_nxt = (state_r != EX_ABORT) && (state_nxt == EX_ABORT);
    layer_valid_nxt = layer_valid_r;
    if (state_r == EX_CMP_START) begin
      layer_valid_nxt = 1'b1;
    end else if (state_nxt == EX_REC || state_nxt == EX_IDLE) begin
      layer_valid_nxt = 1'b0;
    end
  end

  // ------------------------------------------------------------ control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= EX_IDLE;
      wait_r          <= '0;
      drain_cnt_r     <= '0;
      stopped_r       <= 1'b0;
      fatal_r         <= 1'b0;
      exec_idx_r      <= '0;
      ld_task_valid_r <= 1'b0;
      st_task_valid_r <= 1'b0;
      dma_abort_r     <= 1'b0;
      layer_valid_r   <= 1'b0;
      flush_r         <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      wait_r          <= wait_nxt;
      drain_cnt_r     <= drain_cnt_nxt;
      stopped_r       <= stopped_nxt;
      fatal_r         <= fatal_nxt;
      exec_idx_r      <= exec_idx_nxt;
      ld_task_valid_r <= ld_task_valid_nxt;
      st_task_valid_r <= st_task_valid_nxt;
      dma_abort_r     <= dma_abort_nxt;
      layer_valid_r   <= layer_valid_nxt;
      flush_r         <= flush_nxt;
    end
  end

  // ------------------------------------------------------------ command registers
  // Reset so that the status and the task and layer outputs, which other units may decode
  // while their valid is low, are known from reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r     <= '0;
      irq_en_r  <= 1'b0;
      dma_cmd_r <= 1'b0;
    end else if (dispatch) begin
      tag_r     <= i_cmd.tag;
      irq_en_r  <= i_cmd.irq_en;
      dma_cmd_r <= (i_cmd.kind == CMD_DMA);
    end
  end

  // Task and layer registers change only at the dispatch of their own kind of command.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dma_task <= '0;
    end else if (dispatch && i_cmd.kind == CMD_DMA) begin
      o_dma_task <= i_cmd.dma;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_layer     <= '0;
      o_stream    <= '0;
      o_pix_total <= '0;
    end else if (dispatch && i_cmd.kind == CMD_COMPUTE) begin
      o_layer     <= i_cmd.layer;
      o_stream    <= i_cmd.stream;
      o_pix_total <= i_cmd.pix_total;
    end
  end

  // ------------------------------------------------------------ error capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_in_r    <= '0;
      sw_abort_r  <= 1'b0;
      fifo_par_r  <= 1'b0;
      ld_done_r   <= 1'b0;
      st_done_r   <= 1'b0;
      cap_valid_r <= 1'b0;
      abort_req_r <= 1'b0;
      data_err_r  <= 1'b0;
      aborted_r   <= 1'b0;
    end else begin
      err_in_r   <= i_err;
      sw_abort_r <= i_csr_pulse.sw_abort && active;
      fifo_par_r <= i_fifo_par && active;
      ld_done_r  <= i_ld_done && active;
      st_done_r  <= i_st_done && active;
      if (dispatch) begin
        cap_valid_r <= (i_cmd.kind == CMD_REJECT);
        abort_req_r <= 1'b0;
        data_err_r  <= 1'b0;
        aborted_r   <= (i_cmd.kind == CMD_REJECT);
      end else if (active) begin
        if (ev_any) begin
          cap_valid_r <= 1'b1;
        end
        if (ev_abort) begin
          abort_req_r <= 1'b1;
        end
        if (ev_data && !ev_abort) begin
          data_err_r <= 1'b1;
        end
        if (state_nxt == EX_ABORT) begin
          aborted_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dispatch) begin
      cap_cls_r  <= i_cmd.err_cls;
      cap_info_r <= i_cmd.err_info;
      cap_addr_r <= desc_addr;
    end else if (active && ev_any && !cap_valid_r) begin
      cap_cls_r  <= ev_cls;
      cap_info_r <= ev_info;
      cap_addr_r <= ev_addr;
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

  // ------------------------------------------------------------ statistics
  // A DMA command's task counts its poisoned lanes; the band tasks of a compute command
  // do not (the post-processor's count covers what the command wrote).
  always_comb begin
    dma_poison = '0;
    if (dma_cmd_r && ld_done_r) begin
      dma_poison = ld_res_r.poison_count;
    end else if (dma_cmd_r && st_done_r) begin
      dma_poison = st_res_r.poison_count;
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

  always_ff @(posedge i_clk) begin
    if (dispatch) begin
      cycles_r  <= 32'd1;
      nz_macs_r <= '0;
      poison_r  <= '0;
    end else if (active) begin
      cycles_r  <= cycles_r + 32'd1;
      nz_macs_r <= nz_macs_r + (64'(nz_in_r) << L_SHIFT);
      poison_r  <= poison_r + 32'(vpp_poison_in_r) + dma_poison;
    end else if (state_r == EX_REC && !o_rec_push) begin
      cycles_r <= cycles_r + 32'd1;
    end
  end

  // ------------------------------------------------------------ own error reports
  // One pulse per kind; ri_cp_err sends them one per cycle without losing any. A fatal
  // unit report is already in the log, so only the command processor's own fatal
  // detections are reported.
  always_comb begin
    o_own_evt = '0;
    for (int s = 0; s < OWN_N; s++) begin
      o_own_evt[s].src = SRC_CP;
    end
    o_own_evt[OWN_REJ].valid = dispatch && (i_cmd.kind == CMD_REJECT);
    o_own_evt[OWN_REJ].cls = i_cmd.err_cls;
    o_own_evt[OWN_REJ].info = i_cmd.err_info;
    o_own_evt[OWN_REJ].addr = desc_addr;
    o_own_evt[OWN_WR].valid = i_rec_bus_err;
    o_own_evt[OWN_WR].cls = ERR_WR_BUS;
    o_own_evt[OWN_WR].addr = i_rec_addr;
    o_own_evt[OWN_SW].valid = sw_abort_r;
    o_own_evt[OWN_SW].cls = ERR_SW_ABORT;
    o_own_evt[OWN_FIFO].valid = fifo_par_r;
    o_own_evt[OWN_FIFO].cls = ERR_FIFO_CTRL;
    o_fatal_evt = '0;
    o_fatal_evt.src = SRC_CP;
    o_fatal_evt.valid = fatal_set && (i_dq_parity || drain_timeout || i_hung || i_client_hung);
    o_fatal_evt.cls = fatal_cls;
  end

  // ------------------------------------------------------------ record
  always_comb begin
    o_rec = '0;
    o_rec.tag = tag_r;
    o_rec.status = aborted_r ? CPL_ABORTED : (data_err_r || poison_r != '0) ? CPL_POISONED : CPL_OK;
    o_rec.err_class = cap_valid_r ? 8'(cap_cls_r) : 8'd0;
    o_rec.err_info = cap_valid_r ? cap_info_r : 32'd0;
    o_rec.err_addr_lo = cap_valid_r ? cap_addr_r[31:0] : 32'd0;
    o_rec.err_addr_hi = cap_valid_r ? cap_addr_r[AXI_AW-1:32] : 8'd0;
    o_rec.desc_index = exec_idx_r;
    o_rec.poison_count = poison_r;
    o_rec.cycles = cycles_r;
    o_rec.nz_macs_hi = nz_macs_r[63:32];
    o_rec.nz_macs_lo = nz_macs_r[31:0];
  end

  assign o_rec_push      = (state_r == EX_REC) && i_rec_ready && !fatal_set;
  assign o_rec_irq_en    = irq_en_r;
  assign o_rec_aborted   = aborted_r;
  assign o_ld_task_valid = ld_task_valid_r;
  assign o_st_task_valid = st_task_valid_r;
  assign o_dma_abort     = dma_abort_r;
  assign o_layer_valid   = layer_valid_r;
  assign o_nest_start    = (state_r == EX_CMP_START);
  assign o_flush         = flush_r;
  assign o_halt          = fatal_r;
  assign o_nest_halt     = fatal_r || abort_req_r;
  assign o_busy          = (state_r != EX_IDLE) && (state_r != EX_FATAL);
  assign o_stopped       = stopped_r;
  assign o_fatal         = fatal_r;
  assign o_evt_fatal     = fatal_set;
  assign o_cur_tag       = tag_r;

  // ------------------------------------------------------------ elaboration checks
  if ((1 << L_SHIFT) != CFG.NUM_LANES) begin : g_bad_lanes
    $error("ri_cp_exec: NUM_LANES must be a power of two (MAC count is a shift)");
  end
  if (OWN_N != 4) begin : g_bad_kinds
    $error("ri_cp_exec: four own report kinds are defined");
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  // Stability of the DMA task offer; it is withdrawn only by an abort or a fatal error.
  a_ld_task_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ld_task_valid && !i_ld_task_ready && !abort_req_r && !fatal_set |=>
      o_ld_task_valid && $stable(
      o_dma_task
  ));
  a_st_task_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_st_task_valid && !i_st_task_ready && !abort_req_r && !fatal_set |=>
      o_st_task_valid && $stable(
      o_dma_task
  ));
  // A DMA command's task is offered on the port of its direction only.
  a_task_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_ld_task_valid && o_dma_task.dir) && !(o_st_task_valid && !o_dma_task.dir));
  // One command at a time: a DMA task and a compute layer are never both in progress.
  a_one_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((o_ld_task_valid || o_st_task_valid) && o_layer_valid));
  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_take |-> state_r == EX_IDLE);
  // The record is handed over only when nothing of the command is outstanding.
  a_rec_after_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_push |-> !o_dma_abort && !o_ld_task_valid && !o_st_task_valid && !o_layer_valid);
  a_rec_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_DRAIN && state_nxt == EX_REC) |-> i_dma_idle && i_compute_idle);
  a_flush_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |=> !o_flush);
  // Reports that belong to no command (scrubber, fetch and record TIMEOUTs) raise no
  // event for the executing command: its abort request, data flag and capture stay.
  a_no_cmd_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_cmd == '0 && !sw_abort_r && !fifo_par_r && !ld_done_r && !st_done_r |->
      !ev_any && !ev_abort && !ev_data)
  else $error("ri_cp_exec: an event without a command report was classified");
  a_abort_until_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dma_abort && !i_dma_idle && !fatal_r |=> o_dma_abort);
`endif

endmodule
