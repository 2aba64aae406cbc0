// ri_cp_exec: execution and abort sequencer. Dispatches the checked commands in queue
// order: a DMA command as one DMA task on the port of its direction (waits for that
// port's done), a compute command as the band sequencer and loop nest with o_layer and
// o_stream held (waits for the band sequencer's done), a rejected command straight to its
// record. Command overlap: when a resident compute command's fills and weight jobs are
// all handed out and the front units are idle, a following resident compute command
// without wait_prev is dispatched at once; the earlier one becomes the back command,
// whose post-processor jobs finish under o_vpp_layer while the new one computes. At most
// two commands are in flight; the back record is handed over first. Aborts on the events
// ri_cp_rec classifies (command errors, policy-selected data errors, software abort):
// pulse o_flush, hold o_dma_abort until i_dma_idle, wait for every compute unit to be
// idle. A back command's abort flushes both; the front one is then dispatched again from
// its registers unless it has an abort of its own. A front command's abort waits until
// the back record is handed over. Hands the records (ri_cp_rec: first error, counts) to
// the writer (o_rec_push, taken in that cycle) in ring order. Fatal errors stop
// everything. This module holds the state machine, the overlap and fatal decisions and
// the task and layer registers; ri_cp_rec the event inputs and the record state.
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
    input cp_cmd_t i_cmd,
    output logic o_cmd_take,
    // fatal and command errors of the other submodules
    input logic i_dq_parity,  // pulse: descriptor queue parity error
    input logic i_fifo_par,  // pulse: job FIFO parity error of the front command
    input logic i_fifo_par_back,  // pulse: job FIFO parity error of a back command's job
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
    output layer_t o_layer,  // front units: the front command
    output layer_t o_vpp_layer,  // post-processor: the back command while there is one
    output logic o_layer_valid,
    output cp_stream_t o_stream,
    output logic [31:0] o_pix_total,
    output logic o_nest_start,  // starts the band sequencer and the loop nest
    output logic o_nest_cont,  // with o_nest_start: the back command's jobs still run
    input logic i_cmp_done,  // band sequencer: every band of the command done
    output logic o_flush,
    output logic o_halt,  // fatal: nothing new is issued
    output logic o_nest_halt,  // abort or fatal: push no new job
    input logic i_compute_idle,  // every compute unit idle
    // command overlap
    input logic i_front_free,  // all fills and weight jobs handed out, front units idle
    input logic i_nest_last,  // the loop nest runs the front command's last pass
    output logic o_pre_valid,  // the checked command follows the front one, may overlap
    output layer_t o_pre_layer,  // its layer (the decoder loads its first base table)
    output logic o_back_wait,  // the nest's next band-done pulse is the back command's
    input logic i_back_done,  // that pulse
    output logic o_vjob_hold,  // hand out no post-processor job of the front command
    input logic i_post_idle,  // post-processor idle, its writes reported
    // statistics
    input logic [7:0] i_nz_slots,
    input logic [7:0] i_vpp_poison,
    // errors
    input err_evt_t [ERR_IN-1:0] i_err,
    input logic i_acc_err_drain,  // i_err[ERRI_ACC] comes from the accumulator drain path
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

  localparam int unsigned SETTLE_CYC = 2;  // error report pipeline depth
  localparam int unsigned FLUSH_CYC = 2;  // cycles after o_flush before idles are trusted
  localparam int unsigned SLOT_SHIFT = $clog2(DESC_BYTES);

  typedef enum logic [3:0] {
    EX_IDLE,       // wait for a checked command (or a front command to run again)
    EX_DMA_REQ,    // offer the DMA task
    EX_DMA_WAIT,   // wait for the DMA task to finish
    EX_CMP_START,  // layer registered: start the loop nest
    EX_CMP_RUN,    // loop nest running
    EX_SETTLE,     // work done: let error reports in flight arrive
    EX_ABORT,      // flush pulsed, DMA abort held: wait FLUSH_CYC
    EX_DRAIN,      // wait for DMA and compute idle
    EX_REC,        // hand the completion record(s) to the writer
    EX_FATAL       // fatal error: stop until reset
  } ex_state_e;

  // ------------------------------------------------------------ state
  ex_state_e                   state_r;
  ex_state_e                   state_nxt;
  logic      [       1:0]      wait_r;  // settle / flush cycle counter
  logic      [      31:0]      drain_cnt_r;
  logic                        stopped_r;
  logic                        fatal_r;
  logic                        fatal_set;
  logic      [       3:0]      fatal_cls;
  logic      [      15:0]      exec_idx_r;  // ring index of the oldest command in flight
  logic                        bk_v_r;  // a back command is in flight
  logic                        bk_fin_r;  // its last band's post-processor jobs are done
  logic      [       1:0]      bk_quiet_r;  // cycles since then with the post-processor idle
  logic                        rp_cand_r;  // abort of a back command: the front one may run again
  logic                        rp_r;  // the front command is dispatched again from its registers
  logic                        cont_r;  // the nest start is an overlapped one
  logic                        cur_res_r;  // the front command is a resident compute command
  logic      [       1:0]      ff_cnt_r;  // cycles the front has been free
  logic                        ld_task_valid_r;
  logic                        st_task_valid_r;
  logic                        dma_abort_r;
  logic                        layer_valid_r;
  logic                        flush_r;

  logic      [       1:0]      wait_nxt;
  logic      [      31:0]      drain_cnt_nxt;
  logic                        fatal_nxt;
  logic      [      15:0]      exec_idx_nxt;
  logic                        stopped_nxt;
  logic                        ld_task_valid_nxt;
  logic                        st_task_valid_nxt;
  logic                        task_dir;  // direction of the DMA command's task
  logic                        dma_ready;  // its port is ready
  logic                        dma_done;  // its port's done pulse
  logic                        dma_abort_nxt;
  logic                        flush_nxt;
  logic                        layer_valid_nxt;
  logic                        dispatch;  // a command is dispatched from EX_IDLE
  logic                        fresh;  // the checked command is taken (EX_IDLE or overlap)
  logic                        ovl;  // overlapped dispatch: the front command becomes the back
  logic                        ovl_cmd;  // the checked command may overlap its predecessor
  logic                        bk_abort;  // the back command aborts (request or this cycle)
  logic                        bk_push;  // the back record is handed over
  logic                        fr_push;  // the front record is handed over
  logic                        replay;  // EX_REC: the front command runs again
  logic                        active;  // a command is between dispatch and record
  logic      [AXI_AW-1:0]      desc_addr;
  logic                        ev_any;  // this cycle's front command event (ri_cp_rec)
  logic                        bev_any;  // ... back command event
  logic                        bev_aborts;  // ... that aborts
  logic                        fr_abort;  // abort of the front command requested
  logic                        bk_abort_req;  // abort of the back command requested
  logic                        ev_fatal;  // fatal unit report
  logic      [ERR_IN-1:0]      rpt_v;  // registered unit reports (ri_cp_rec): valid
  logic      [ERR_IN-1:0][3:0] rpt_cls;  // ... and class
  logic                        drain_timeout;

  // ------------------------------------------------------------ dispatch
  // A resident compute command without wait_prev may overlap a resident compute command.
  assign ovl_cmd = (i_cmd.kind == CMD_COMPUTE) && !i_cmd.layer.is_pool &&
                   !i_cmd.stream.ext_io && !i_cmd.wait_prev;

  assign dispatch = (state_r == EX_IDLE) && (rp_r || i_cmd_valid) && i_csr.enable &&
                    !stopped_r && !fatal_r && !fatal_set;

  // The front has been free for SETTLE_CYC cycles, so every report of its units about
  // the running command has been classified; no event is taken in the switch cycle.
  assign ovl = (state_r == EX_CMP_RUN) && cur_res_r && !bk_v_r && !fr_abort &&
               !ev_any && !i_cmp_done && i_front_free && (ff_cnt_r == 2'(SETTLE_CYC)) &&
               i_cmd_valid && ovl_cmd && i_csr.enable && !stopped_r && !fatal_r && !fatal_set;

  assign fresh = (dispatch && !rp_r) || ovl;

  // Next-command announcement to the weight stream decoder: the checked command is the
  // next to run and may overlap the front command, which is in its last pass, so no
  // weight job of the front command needs another base table and nothing runs between
  // the two (a DMA command that could rewrite the weights would come first in the
  // queue). An abort of the front command withdraws it (the flush drops the table). The
  // enable bit is left out, so no unit input reaches the output: a command announced
  // while the block is disabled still runs next once it is enabled again.
  assign o_pre_valid = (state_r == EX_CMP_RUN) && cur_res_r && !fr_abort && i_nest_last &&
                       i_cmd_valid && ovl_cmd && !stopped_r && !fatal_r;
  assign o_pre_layer = i_cmd.layer;
  assign o_cmd_take = fresh;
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

  // ------------------------------------------------------------ record state
  ri_cp_rec #(
      .CFG  (CFG),
      .OWN_N(OWN_N)
  ) u_rec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_err_policy   (i_csr.err_policy),
      .i_sw_abort     (i_csr_pulse.sw_abort),
      .i_cmd          (i_cmd),
      .i_active       (active),
      .i_fresh        (fresh),
      .i_dispatch     (dispatch),
      .i_restart      (dispatch || ovl),
      .i_ovl          (ovl),
      .i_rej          (dispatch && !rp_r && (i_cmd.kind == CMD_REJECT)),
      .i_in_rec       (state_r == EX_REC),
      .i_fr_push      (fr_push),
      .i_bk_v         (bk_v_r),
      .i_desc_addr    (desc_addr),
      .i_exec_idx     (exec_idx_r),
      .i_fifo_par     (i_fifo_par),
      .i_fifo_par_back(i_fifo_par_back),
      .i_rec_bus_err  (i_rec_bus_err),
      .i_rec_addr     (i_rec_addr),
      .i_ld_done      (i_ld_done),
      .i_ld_result    (i_ld_result),
      .i_st_done      (i_st_done),
      .i_st_result    (i_st_result),
      .i_nz_slots     (i_nz_slots),
      .i_vpp_poison   (i_vpp_poison),
      .i_err          (i_err),
      .i_acc_err_drain(i_acc_err_drain),
      .o_ev_any       (ev_any),
      .o_bev_any      (bev_any),
      .o_bev_aborts   (bev_aborts),
      .o_fr_abort     (fr_abort),
      .o_bk_abort     (bk_abort_req),
      .o_rpt_v        (rpt_v),
      .o_rpt_cls      (rpt_cls),
      .o_fetch_to     (o_fetch_to),
      .o_rec_to       (o_rec_to),
      .o_cur_tag      (o_cur_tag),
      .o_own_evt      (o_own_evt),
      .o_rec          (o_rec),
      .o_rec_irq_en   (o_rec_irq_en),
      .o_rec_aborted  (o_rec_aborted)
  );

  // ------------------------------------------------------------ fatal errors
  // A fatal class is fatal from any source.
  always_comb begin
    ev_fatal = 1'b0;
    for (int k = 0; k < ERR_IN; k++) begin
      if (k != ERRI_CP && rpt_v[k] && cls_is_fatal(rpt_cls[k])) begin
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

  // ------------------------------------------------------------ back command
  // The back record is handed over after the last band-done pulse of its jobs and
  // SETTLE_CYC quiet cycles with the post-processor idle, while the front command runs;
  // after an abort it is handed over in EX_REC, before the front record.
  assign bk_abort = bk_v_r && (bk_abort_req || bev_aborts);
  assign bk_push = bk_v_r && i_rec_ready && !fatal_set &&
                   (((state_r == EX_CMP_START || state_r == EX_CMP_RUN) && !bk_abort &&
                     !bev_any && bk_fin_r && (bk_quiet_r == 2'(SETTLE_CYC))) ||
                    (state_r == EX_REC));
  assign replay = (state_r == EX_REC) && !bk_v_r && rp_cand_r && !fr_abort;
  assign fr_push = (state_r == EX_REC) && !bk_v_r && !replay && i_rec_ready && !fatal_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bk_v_r     <= 1'b0;
      bk_fin_r   <= 1'b0;
      bk_quiet_r <= '0;
      rp_cand_r  <= 1'b0;
      rp_r       <= 1'b0;
      cont_r     <= 1'b0;
      ff_cnt_r   <= '0;
      cur_res_r  <= 1'b0;
    end else begin
      if (ovl) begin
        bk_v_r <= 1'b1;
      end else if (bk_push) begin
        bk_v_r <= 1'b0;
      end
      if (ovl || bk_push) begin
        bk_fin_r <= 1'b0;
      end else if (i_back_done && o_back_wait) begin
        bk_fin_r <= 1'b1;
      end
      if (bk_fin_r && i_post_idle && !bev_any) begin
        bk_quiet_r <= (bk_quiet_r == 2'(SETTLE_CYC)) ? bk_quiet_r : bk_quiet_r + 2'd1;
      end else begin
        bk_quiet_r <= '0;
      end
      if (state_r != EX_ABORT && state_nxt == EX_ABORT && bk_v_r) begin
        rp_cand_r <= 1'b1;
      end else if (state_r == EX_REC && !bk_v_r) begin
        rp_cand_r <= 1'b0;
      end
      if (replay) begin
        rp_r <= 1'b1;
      end else if (dispatch) begin
        rp_r <= 1'b0;
      end
      if (ovl) begin
        cont_r <= 1'b1;
      end else if (dispatch) begin
        cont_r <= 1'b0;
      end
      if (state_r == EX_CMP_RUN && i_front_free && !bk_v_r && !ev_any) begin
        ff_cnt_r <= (ff_cnt_r == 2'(SETTLE_CYC)) ? ff_cnt_r : ff_cnt_r + 2'd1;
      end else begin
        ff_cnt_r <= '0;
      end
      if (fresh) begin
        cur_res_r <= (i_cmd.kind == CMD_COMPUTE) && !i_cmd.layer.is_pool && !i_cmd.stream.ext_io;
      end
    end
  end

  // ------------------------------------------------------------ FSM
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      EX_IDLE: begin
        if (dispatch && rp_r) begin
          state_nxt = EX_CMP_START;
        end else if (dispatch) begin
          case (i_cmd.kind)
            CMD_DMA:     state_nxt = EX_DMA_REQ;
            CMD_COMPUTE: state_nxt = EX_CMP_START;
            default:     state_nxt = EX_REC;
          endcase
        end
      end
      EX_DMA_REQ: begin
        if (fr_abort) begin
          state_nxt = EX_ABORT;
        end else if (dma_ready) begin
          state_nxt = EX_DMA_WAIT;
        end
      end
      EX_DMA_WAIT: begin
        if (fr_abort) begin
          state_nxt = EX_ABORT;
        end else if (dma_done) begin
          state_nxt = EX_SETTLE;
        end
      end
      EX_CMP_START: state_nxt = EX_CMP_RUN;
      EX_CMP_RUN: begin
        // A front abort waits until the back record is handed over; a back abort
        // flushes both commands.
        if (ovl) begin
          state_nxt = EX_CMP_START;
        end else if ((bk_v_r && bk_abort_req) || (!bk_v_r && fr_abort)) begin
          state_nxt = EX_ABORT;
        end else if (i_cmp_done && !fr_abort) begin
          state_nxt = EX_SETTLE;
        end
      end
      EX_SETTLE: begin
        if (fr_abort) begin
          state_nxt = EX_ABORT;
        end else if (wait_r >= 2'(SETTLE_CYC - 1) && i_dma_idle && i_compute_idle) begin
          // The idle inputs include the scratchpad's pending write reports, so a
          // read-modify-write's late SPM_UE is classified before the record.
          state_nxt = EX_REC;
        end
      end
      EX_ABORT:  if (wait_r == 2'(FLUSH_CYC - 1)) state_nxt = EX_DRAIN;
      EX_DRAIN:  if (i_dma_idle && i_compute_idle) state_nxt = EX_REC;
      EX_REC:    if (replay || fr_push) state_nxt = EX_IDLE;
      EX_FATAL:  state_nxt = EX_FATAL;
      default:   state_nxt = EX_IDLE;
    endcase
    if (fatal_set || fatal_r) begin
      state_nxt = EX_FATAL;
    end
  end

  // ------------------------------------------------------------ control next state
  always_comb begin
    wait_nxt      = (state_nxt != state_r) ? 2'd0 : (wait_r == 2'd3) ? wait_r : wait_r + 2'd1;
    drain_cnt_nxt = (state_r == EX_DRAIN) ? drain_cnt_r + 32'd1 : 32'd0;
    fatal_nxt     = fatal_r || fatal_set;
    exec_idx_nxt  = o_rec_push ? exec_idx_r + 16'd1 : exec_idx_r;
    stopped_nxt   = stopped_r;
    if (o_rec_push && o_rec_aborted && i_csr.stop_on_error) begin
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
  // while their valid is low, are known from reset. Task and layer registers change only
  // at the dispatch of their own kind of command.
  // The post-processor's layer follows the front layer at a dispatch without a back
  // command, and when the back record is handed over (the post-processor is idle then and
  // no job of the front command has been handed to it).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dma_task <= '0;
    end else if (fresh && i_cmd.kind == CMD_DMA) begin
      o_dma_task <= i_cmd.dma;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_layer     <= '0;
      o_stream    <= '0;
      o_pix_total <= '0;
    end else if (fresh && i_cmd.kind == CMD_COMPUTE) begin
      o_layer     <= i_cmd.layer;
      o_stream    <= i_cmd.stream;
      o_pix_total <= i_cmd.pix_total;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_vpp_layer <= '0;
    end else if (dispatch && !rp_r && i_cmd.kind == CMD_COMPUTE) begin
      o_vpp_layer <= i_cmd.layer;
    end else if (bk_push) begin
      o_vpp_layer <= o_layer;
    end
  end

  // ------------------------------------------------------------ own fatal report
  // A fatal unit report is already in the log, so only the command processor's own fatal
  // detections are reported.
  always_comb begin
    o_fatal_evt       = '0;
    o_fatal_evt.src   = SRC_CP;
    o_fatal_evt.valid = fatal_set && (i_dq_parity || drain_timeout || i_hung || i_client_hung);
    o_fatal_evt.cls   = fatal_cls;
  end

  assign o_rec_push      = bk_push || fr_push;
  assign o_ld_task_valid = ld_task_valid_r;
  assign o_st_task_valid = st_task_valid_r;
  assign o_dma_abort     = dma_abort_r;
  assign o_layer_valid   = layer_valid_r;
  assign o_nest_start    = (state_r == EX_CMP_START);
  assign o_nest_cont     = cont_r;
  assign o_flush         = flush_r;
  assign o_halt          = fatal_r;
  assign o_nest_halt     = fatal_r || fr_abort || (bk_v_r && bk_abort_req);
  assign o_back_wait     = bk_v_r && !bk_fin_r;
  // The front command's post-processor jobs wait for the post-processor's layer. (A
  // pending abort does not hold them: an offered job stays offered until taken or
  // flushed.)
  assign o_vjob_hold     = bk_v_r;
  assign o_busy          = (state_r != EX_IDLE) && (state_r != EX_FATAL);
  assign o_stopped       = stopped_r;
  assign o_fatal         = fatal_r;
  assign o_evt_fatal     = fatal_set;

  // ------------------------------------------------------------ elaboration checks
  if (OWN_N != 4) begin : g_bad_kinds
    $error("ri_cp_exec: four own report kinds are defined");
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  // Stability of the DMA task offer; it is withdrawn only by an abort or a fatal error.
  a_ld_task_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ld_task_valid && !i_ld_task_ready && !fr_abort && !fatal_set |=>
      o_ld_task_valid && $stable(
      o_dma_task
  ));
  a_st_task_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_st_task_valid && !i_st_task_ready && !fr_abort && !fatal_set |=>
      o_st_task_valid && $stable(
      o_dma_task
  ));
  // A DMA command's task is offered on the port of its direction only.
  a_task_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_ld_task_valid && o_dma_task.dir) && !(o_st_task_valid && !o_dma_task.dir));
  // A DMA task and a compute layer are never both in progress.
  a_one_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((o_ld_task_valid || o_st_task_valid) && o_layer_valid));
  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_take |-> state_r == EX_IDLE || state_r == EX_CMP_RUN);
  // Command overlap: two commands at most, both resident compute commands, and the back
  // record first; the front command cannot finish while the back one is in flight.
  a_two_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ovl |-> !bk_v_r && cur_res_r);
  a_back_resident :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bk_v_r |-> !o_ld_task_valid && !o_st_task_valid && cur_res_r);
  a_back_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fr_push |-> !bk_v_r);
  a_back_no_cmp_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bk_v_r && !fatal_r |-> !i_cmp_done && state_r != EX_SETTLE);
  a_push_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bk_push && fr_push));
  // The record is handed over only when nothing of the command is outstanding.
  a_rec_after_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fr_push |-> !o_dma_abort && !o_ld_task_valid && !o_st_task_valid && !o_layer_valid);
  a_back_rec_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bk_push |-> (bk_fin_r && i_post_idle) || (state_r == EX_REC));
  a_rec_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_DRAIN && state_nxt == EX_REC) |-> i_dma_idle && i_compute_idle);
  a_rec_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EX_SETTLE && state_nxt == EX_REC) |-> i_dma_idle && i_compute_idle);
  a_flush_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |=> !o_flush);
  a_abort_until_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dma_abort && !i_dma_idle && !fatal_r |=> o_dma_abort);
  c_overlap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ovl);
  c_replay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replay);
`endif

endmodule
