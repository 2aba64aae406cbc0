// ri_cp_top: command processor. Fetches 64-byte descriptors from the ring into the
// parity-protected queue (ri_cp_fetch, ri_cp_dq), checks and decodes the next command
// while the current one runs (ri_cp_check), runs DMA commands as DMA tasks on the port
// of their direction, and compute commands as bands (ri_cp_band: band loads on the load
// port, band stores on the store port, full/empty barriers per scratchpad buffer; a
// resident command is one band) through the loop nest with the bank barrier (ri_cp_exec,
// ri_cp_nest), aborts on command errors, and writes each completion record after every
// write of the command has its response (ri_cp_cpl). ri_cp_err sends the unit's own
// error reports one per cycle and turns a fetch or record response that never comes into
// a fatal HUNG. Command overlap: a resident compute command may start while the previous
// one's last banks drain through the post-processor, which keeps that command's layer
// (o_vpp_layer). All job and task outputs are valid/ready handshakes from registers.
module ri_cp_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NBY = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned NSP = SPM_PORTS  // scratchpad requester ports
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // register file
    input  csr_t                      i_csr,
    input  csr_pulse_t                i_csr_pulse,
    output cp_sts_t                   o_sts,
    output cp_evt_t                   o_evt,
    // descriptor fetch read client
    output logic                      o_fetch_ar_valid,
    input  logic                      i_fetch_ar_ready,
    output logic       [  AXI_AW-1:0] o_fetch_ar_addr,
    output logic       [AXI_LENW-1:0] o_fetch_ar_len,
    input  logic                      i_fetch_r_valid,
    output logic                      o_fetch_r_ready,
    input  logic       [      WB-1:0] i_fetch_r_data,
    input  logic       [    NSUB-1:0] i_fetch_r_poison,
    input  logic       [         1:0] i_fetch_r_resp,
    input  logic                      i_fetch_r_last,
    // completion record write client
    output logic                      o_cpl_aw_valid,
    input  logic                      i_cpl_aw_ready,
    output logic       [  AXI_AW-1:0] o_cpl_aw_addr,
    output logic       [AXI_LENW-1:0] o_cpl_aw_len,
    output logic                      o_cpl_w_valid,
    input  logic                      i_cpl_w_ready,
    output logic       [      WB-1:0] o_cpl_w_data,
    output logic       [     NBY-1:0] o_cpl_w_strb,
    output logic                      o_cpl_w_last,
    input  logic                      i_cpl_b_valid,
    output logic                      o_cpl_b_ready,
    input  logic       [         1:0] i_cpl_b_resp,
    // DMA tasks: load port and store port
    output logic                      o_ld_task_valid,
    input  logic                      i_ld_task_ready,
    output dma_task_t                 o_ld_task,
    input  logic                      i_ld_done,
    input  dma_done_t                 i_ld_result,
    output logic                      o_st_task_valid,
    input  logic                      i_st_task_ready,
    output dma_task_t                 o_st_task,
    input  logic                      i_st_done,
    input  dma_done_t                 i_st_result,
    output logic                      o_dma_abort,
    input  logic                      i_dma_idle,
    // scratchpad writes whose error report may still come, per port (ri_pkg SPM_P_*)
    /* verilator lint_off UNUSEDSIGNAL */  // only the DMA and post-processor write ports
    input  logic       [     NSP-1:0] i_spm_wr_pend,
    /* verilator lint_on UNUSEDSIGNAL */
    // layer parameters of the running compute or pool command (front units), and of the
    // command whose post-processor jobs run (post-processor)
    output layer_t                    o_layer,
    output layer_t                    o_vpp_layer,
    output logic                      o_layer_valid,
    // window fills
    output logic                      o_fill_valid,
    input  logic                      i_fill_ready,
    output win_fill_t                 o_fill,
    // weight jobs, and the next command announced to the decoder (its first base table)
    output logic                      o_wsd_pre_valid,
    output layer_t                    o_wsd_pre_layer,
    output logic                      o_wjob_valid,
    input  logic                      i_wjob_ready,
    output wsd_job_t                  o_wjob,
    // post-processor jobs; i_vpp_done pulses when a job's outputs are all written
    output logic                      o_vjob_valid,
    input  logic                      i_vjob_ready,
    output vpp_job_t                  o_vjob,
    input  logic                      i_vpp_done,
    // compute pipeline flush on abort, and idle status of every compute unit
    output logic                      o_flush,
    input  logic                      i_wsd_idle,
    input  logic                      i_bsch_idle,
    input  logic                      i_awin_idle,
    input  logic                      i_acc_idle,
    input  logic                      i_acc_upd_idle,    // accumulator update path empty
    input  logic                      i_vpp_idle,
    // statistics for the completion record
    input  logic       [         7:0] i_nz_slots,
    input  logic       [         7:0] i_vpp_poison,
    // error reports of every unit (ERRI_*), and this unit's own
    input  err_evt_t   [  ERR_IN-1:0] i_err,
    input  logic                      i_acc_err_drain,   // i_err[ERRI_ACC] from the drain path
    output err_evt_t                  o_err,
    input  logic                      i_hung
);

  localparam int unsigned DQ_CNT_W = $clog2(CFG.DQ_DEPTH + 1);
  localparam int unsigned OWN_N = 4;  // own report kinds

  // ------------------------------------------------------------ nets
  logic                      dq_push_valid;
  dq_entry_t                 dq_push_data;
  logic       [DQ_CNT_W-1:0] dq_count;
  logic       [DQ_CNT_W-1:0] fetch_outst;
  logic                      dq_head_valid;
  dq_entry_t                 dq_head;
  logic                      dq_head_par_err;
  logic                      dq_pop;
  logic                      dq_inj_done;
  logic                      nest_inj_done;
  logic                      dq_parity;
  logic                      cmd_valid;
  cp_cmd_t                   cmd;
  logic                      cmd_take;
  logic                      halt;
  logic                      nest_halt;
  logic                      nest_start;
  logic                      nest_busy;
  logic                      nest_par_err;
  logic                      nest_par_err_back;
  logic                      nest_cont;
  logic                      nest_front_done;
  logic                      nest_last_pass;
  logic                      front_free;
  logic                      post_idle;
  logic                      back_wait;
  logic                      vjob_hold;
  logic                      band_done_front;
  logic       [        31:0] pix_total;
  cp_stream_t                stream;
  logic                      cmp_done;
  logic                      band_busy;
  logic                      band_valid;
  logic                      band_ready;
  cp_band_t                  band;
  logic                      band_done;
  logic                      bar_load;
  logic                      bar_in;
  logic                      bar_out;
  logic                      bar_store;
  logic                      compute_idle;
  logic                      dma_idle;
  logic                      rec_push;
  logic                      rec_ready;
  cpl_rec_t                  rec;
  logic                      rec_irq_en;
  logic                      rec_aborted;
  logic                      rec_bus_err;
  logic       [  AXI_AW-1:0] rec_bus_addr;
  logic                      evt_done;
  logic                      evt_cmd_err;
  logic                      evt_fatal;
  logic       [        15:0] cons_index;
  logic                      busy;
  logic                      stopped;
  logic                      fatal;
  logic       [        15:0] cur_tag;
  err_evt_t                  fatal_evt;
  err_evt_t   [   OWN_N-1:0] own_evt;
  logic                      fetch_to;
  logic                      rec_to;
  logic                      client_hung;
  logic                      ex_ld_valid;
  logic                      ex_st_valid;
  dma_task_t                 ex_task;
  logic                      bd_ld_valid;
  dma_task_t                 bd_ld_task;
  logic                      bd_st_valid;
  dma_task_t                 bd_st_task;

  // DMA task ports: a DMA command's task (execution sequencer) on the port of its
  // direction, or a compute command's band loads and stores (band sequencer). One
  // command runs at a time, so at most one source offers on a port; every term is a
  // register.
  assign o_ld_task_valid = ex_ld_valid || bd_ld_valid;
  assign o_ld_task       = bd_ld_valid ? bd_ld_task : ex_task;
  assign o_st_task_valid = ex_st_valid || bd_st_valid;
  assign o_st_task       = bd_st_valid ? bd_st_task : ex_task;

  // ------------------------------------------------------------ ring fetch
  ri_cp_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (i_csr.enable),
      .i_halt       (halt),
      .i_ring_base  (i_csr.ring_base),
      .i_ring_log2  (i_csr.ring_log2),
      .i_ring_prod  (i_csr.ring_prod),
      .i_dq_count   (dq_count),
      .o_outstanding(fetch_outst),
      .o_ar_valid   (o_fetch_ar_valid),
      .i_ar_ready   (i_fetch_ar_ready),
      .o_ar_addr    (o_fetch_ar_addr),
      .o_ar_len     (o_fetch_ar_len),
      .i_r_valid    (i_fetch_r_valid),
      .o_r_ready    (o_fetch_r_ready),
      .i_r_data     (i_fetch_r_data),
      .i_r_poison   (i_fetch_r_poison),
      .i_r_resp     (i_fetch_r_resp),
      .i_r_last     (i_fetch_r_last),
      .o_push_valid (dq_push_valid),
      .o_push_data  (dq_push_data)
  );

  // ------------------------------------------------------------ descriptor queue
  ri_cp_dq #(
      .CFG(CFG)
  ) u_dq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(dq_push_valid),
      .i_push_data (dq_push_data),
      .i_inj_arm   (i_csr.inj_arm),
      .i_inj_every (i_csr.inj_every),
      .i_inj_target(i_csr.inj_target),
      .i_inj_mask  (i_csr.inj_mask),
      .o_inj_done  (dq_inj_done),
      .o_pop_valid (dq_head_valid),
      .o_pop_data  (dq_head),
      .o_parity_err(dq_head_par_err),
      .i_pop       (dq_pop),
      .o_count     (dq_count)
  );

  // ------------------------------------------------------------ descriptor check
  ri_cp_check #(
      .CFG(CFG)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_halt        (halt),
      .i_head_valid  (dq_head_valid),
      .i_head        (dq_head),
      .i_head_par_err(dq_head_par_err),
      .o_pop         (dq_pop),
      .o_dq_parity   (dq_parity),
      .o_cmd_valid   (cmd_valid),
      .o_cmd         (cmd),
      .i_cmd_take    (cmd_take)
  );

  // ------------------------------------------------------------ execution and abort
  // The post-processor and every write it issued are done, with no scratchpad write
  // report (read-modify-write) still to come, so the report is classified before the
  // record: the one term that gates both kinds of record (a command's own, and a back
  // command's while the next one computes).
  assign post_idle = i_vpp_idle && !i_spm_wr_pend[SPM_P_VPP_WR];
  assign compute_idle = i_wsd_idle && i_bsch_idle && i_awin_idle && i_acc_idle &&
                        post_idle && !nest_busy && !band_busy;
  // DMA loads (band loads included) likewise wait for their write reports.
  assign dma_idle = i_dma_idle && !i_spm_wr_pend[SPM_P_DMA_WR];
  // The front units hold no work of the running command: its fills and weight jobs are
  // all handed out and the decoder, window, scheduler (with the MAC array in its delay
  // lines) and the accumulator's update path are idle.
  assign front_free = nest_front_done && i_wsd_idle && i_bsch_idle && i_awin_idle && i_acc_upd_idle;
  // The nest's band-done pulses come in band order: while the back command waits for its
  // last band, the pulse is its own, not the band sequencer's.
  assign band_done_front = band_done && !back_wait;

  ri_cp_exec #(
      .CFG  (CFG),
      .OWN_N(OWN_N)
  ) u_exec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_csr          (i_csr),
      .i_csr_pulse    (i_csr_pulse),
      .i_cmd_valid    (cmd_valid),
      .i_cmd          (cmd),
      .o_cmd_take     (cmd_take),
      .i_dq_parity    (dq_parity),
      .i_fifo_par     (nest_par_err),
      .i_fifo_par_back(nest_par_err_back),
      .i_rec_bus_err  (rec_bus_err),
      .i_rec_addr     (rec_bus_addr),
      .o_ld_task_valid(ex_ld_valid),
      .i_ld_task_ready(i_ld_task_ready),
      .o_st_task_valid(ex_st_valid),
      .i_st_task_ready(i_st_task_ready),
      .o_dma_task     (ex_task),
      .i_ld_done      (i_ld_done),
      .i_ld_result    (i_ld_result),
      .i_st_done      (i_st_done),
      .i_st_result    (i_st_result),
      .o_dma_abort    (o_dma_abort),
      .i_dma_idle     (dma_idle),
      .o_layer        (o_layer),
      .o_vpp_layer    (o_vpp_layer),
      .o_layer_valid  (o_layer_valid),
      .o_stream       (stream),
      .o_pix_total    (pix_total),
      .o_nest_start   (nest_start),
      .o_nest_cont    (nest_cont),
      .i_cmp_done     (cmp_done),
      .o_flush        (o_flush),
      .o_halt         (halt),
      .o_nest_halt    (nest_halt),
      .i_compute_idle (compute_idle),
      .i_front_free   (front_free),
      .i_nest_last    (nest_last_pass),
      .o_pre_valid    (o_wsd_pre_valid),
      .o_pre_layer    (o_wsd_pre_layer),
      .o_back_wait    (back_wait),
      .i_back_done    (band_done),
      .o_vjob_hold    (vjob_hold),
      .i_post_idle    (post_idle),
      .i_nz_slots     (i_nz_slots),
      .i_vpp_poison   (i_vpp_poison),
      .i_err          (i_err),
      .i_acc_err_drain(i_acc_err_drain),
      .i_hung         (i_hung),
      .i_client_hung  (client_hung),
      .o_fatal_evt    (fatal_evt),
      .o_own_evt      (own_evt),
      .o_fetch_to     (fetch_to),
      .o_rec_to       (rec_to),
      .o_rec_push     (rec_push),
      .i_rec_ready    (rec_ready),
      .o_rec          (rec),
      .o_rec_irq_en   (rec_irq_en),
      .o_rec_aborted  (rec_aborted),
      .o_busy         (busy),
      .o_stopped      (stopped),
      .o_fatal        (fatal),
      .o_evt_fatal    (evt_fatal),
      .o_cur_tag      (cur_tag)
  );

  // ------------------------------------------------------------ own reports, client waits
  ri_cp_err #(
      .OWN_N(OWN_N)
  ) u_err (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fatal_evt  (fatal_evt),
      .i_own_evt    (own_evt),
      .o_err        (o_err),
      .i_drain_limit(i_csr.drain_limit),
      .i_fetch_to   (fetch_to),
      .i_fetch_busy (fetch_outst != '0),
      .i_fetch_done (i_fetch_r_valid && o_fetch_r_ready && i_fetch_r_last),
      .i_rec_to     (rec_to),
      .i_rec_issue  (o_cpl_aw_valid && i_cpl_aw_ready),
      .i_rec_done   (i_cpl_b_valid && o_cpl_b_ready),
      .o_client_hung(client_hung)
  );

  // ------------------------------------------------------------ band sequencer
  ri_cp_band #(
      .CFG(CFG)
  ) u_band (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (nest_start),
      .i_layer     (o_layer),
      .i_stream    (stream),
      .i_pix_total (pix_total),
      .i_halt      (nest_halt),
      .i_flush     (o_flush),
      .o_done      (cmp_done),
      .o_busy      (band_busy),
      .o_ld_valid  (bd_ld_valid),
      .i_ld_ready  (i_ld_task_ready),
      .o_ld_task   (bd_ld_task),
      .i_ld_done   (i_ld_done),
      .o_st_valid  (bd_st_valid),
      .i_st_ready  (i_st_task_ready),
      .o_st_task   (bd_st_task),
      .i_st_done   (i_st_done),
      .o_band_valid(band_valid),
      .i_band_ready(band_ready),
      .o_band      (band),
      .i_band_done (band_done_front),
      .o_bar_load  (bar_load),
      .o_bar_in    (bar_in),
      .o_bar_out   (bar_out),
      .o_bar_store (bar_store)
  );

  // ------------------------------------------------------------ loop nest
  ri_cp_nest #(
      .CFG(CFG)
  ) u_nest (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (nest_start),
      .i_cont        (nest_cont),
      .i_layer       (o_layer),
      .i_band_valid  (band_valid),
      .o_band_ready  (band_ready),
      .i_band        (band),
      .o_band_done   (band_done),
      .i_flush       (o_flush),
      .i_halt        (nest_halt),
      .i_csr         (i_csr),
      .o_inj_done    (nest_inj_done),
      .o_busy        (nest_busy),
      .o_par_err     (nest_par_err),
      .o_par_err_back(nest_par_err_back),
      .o_front_done  (nest_front_done),
      .o_last_pass   (nest_last_pass),
      .i_vjob_hold   (vjob_hold),
      .o_fill_valid  (o_fill_valid),
      .i_fill_ready  (i_fill_ready),
      .o_fill        (o_fill),
      .o_wjob_valid  (o_wjob_valid),
      .i_wjob_ready  (i_wjob_ready),
      .o_wjob        (o_wjob),
      .o_vjob_valid  (o_vjob_valid),
      .i_vjob_ready  (i_vjob_ready),
      .o_vjob        (o_vjob),
      .i_vpp_done    (i_vpp_done)
  );

  // ------------------------------------------------------------ completion writer
  ri_cp_cpl #(
      .CFG(CFG)
  ) u_cpl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_halt       (halt),
      .i_cpl_base   (i_csr.cpl_base),
      .i_ring_log2  (i_csr.ring_log2),
      .i_rec_push   (rec_push),
      .o_rec_ready  (rec_ready),
      .i_rec        (rec),
      .i_irq_en     (rec_irq_en),
      .i_aborted    (rec_aborted),
      .o_aw_valid   (o_cpl_aw_valid),
      .i_aw_ready   (i_cpl_aw_ready),
      .o_aw_addr    (o_cpl_aw_addr),
      .o_aw_len     (o_cpl_aw_len),
      .o_w_valid    (o_cpl_w_valid),
      .i_w_ready    (i_cpl_w_ready),
      .o_w_data     (o_cpl_w_data),
      .o_w_strb     (o_cpl_w_strb),
      .o_w_last     (o_cpl_w_last),
      .i_b_valid    (i_cpl_b_valid),
      .o_b_ready    (o_cpl_b_ready),
      .i_b_resp     (i_cpl_b_resp),
      .o_cons_index (cons_index),
      .o_evt_done   (evt_done),
      .o_evt_cmd_err(evt_cmd_err),
      .o_bus_err    (rec_bus_err),
      .o_bus_addr   (rec_bus_addr)
  );

  // ------------------------------------------------------------ status and events
  always_comb begin
    o_sts.busy       = busy;
    o_sts.stopped    = stopped;
    o_sts.fatal      = fatal;
    o_sts.cons_index = cons_index;
    o_sts.dq_count   = 8'(dq_count);
    o_sts.cur_tag    = cur_tag;
    o_sts.bar_load   = bar_load;
    o_sts.bar_in     = bar_in;
    o_sts.bar_out    = bar_out;
    o_sts.bar_store  = bar_store;
  end

  // Events are registered, so no input (B response, hung level, fetch beat) reaches the
  // register file's event inputs combinationally; each still lasts one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt <= '0;
    end else begin
      o_evt.done     <= evt_done;
      o_evt.cmd_err  <= evt_cmd_err;
      o_evt.fatal    <= evt_fatal;
      // Queue and job-FIFO injections use different targets, so at most one pulses.
      o_evt.inj_done <= dq_inj_done || nest_inj_done;
    end
  end

  // ------------------------------------------------------------ elaboration checks
  if ($bits(dma_desc_t) != DESC_BITS || $bits(cmp_desc_t) != DESC_BITS) begin : g_bad_desc
    $error("ri_cp_top: descriptor layout is not %0d bits", DESC_BITS);
  end
  if ($bits(cpl_rec_t) != CPL_BITS) begin : g_bad_cpl
    $error("ri_cp_top: completion record is not %0d bits", CPL_BITS);
  end
  if (CFG.DQ_DEPTH < 2 || CFG.DQ_DEPTH > 255) begin : g_bad_dq
    $error("ri_cp_top: DQ_DEPTH must be 2..255");
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (DQ_CNT_W + 1)'(dq_count) + (DQ_CNT_W + 1)'(fetch_outst) <=
      (DQ_CNT_W + 1)'(CFG.DQ_DEPTH));
  a_one_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((ex_ld_valid || ex_st_valid) && (nest_busy || band_busy || o_fill_valid ||
      o_wjob_valid || o_vjob_valid)));
  // Each port has one source at a time.
  a_ld_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ex_ld_valid && bd_ld_valid));
  a_st_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ex_st_valid && bd_st_valid));
  a_jobs_with_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fill_valid || o_wjob_valid || o_vjob_valid) |-> o_layer_valid);
  a_cpl_after_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_push |-> !o_dma_abort);
  a_r_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fetch_r_ready);
`endif
endmodule
