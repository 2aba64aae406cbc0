// ri_vpp_ctrl: post-processor job sequencing. Accepts a job when idle, starts the
// parameter prefetch and the pixel address computation, waits for i_bank_full of the
// job's bank, drains entries 0..nent-1 into a two-entry buffer (a request only when a
// buffer slot is free or will be by the response, ACC_DRAIN_LAT cycles later), and
// issues one row per cycle into the lane pipeline: row r of entry e is channel
// m = ch0 + 4e + r, skipped (a bubble) when m >= out_c. A row waits for its parameter
// record, its residual elements (residual layers) and for the transpose-buffer credit of
// every pixel whose word it completes. A PWL layer's job at the origin (oy0 = ox0 = ch0 =
// 0, the first job of every command) loads the table before its records.
// After the last entry's last row is issued the bank is released (o_bank_release, one
// cycle); o_job_done pulses once the pipeline and the transpose buffer are empty, i.e.
// after the job's last write was accepted. i_flush abandons the job: nothing is
// released, the buffer, credits and counters reset. Drain-buffer parity (FIFO ID 20):
// each value carries one even-parity bit over its data and poison (data field), each
// entry one bit over its entry number and bank (control field); both are written with
// the entry (inverted on i_eb_flip_*) and checked at every row issued from it. A failing
// value is issued poisoned; a failing control field poisons every row of the entry and is
// reported (FIFO_CTRL, the command aborts); each field of an entry reports once.
// Handshakes: i_job_valid/o_job_ready; drain requests and row issue have no handshake.
module ri_vpp_ctrl
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned L = CFG.NUM_LANES,
    localparam int unsigned R = ACC_ROWS,
    localparam int unsigned EW = acc_entry_w(CFG),
    localparam int unsigned NBY = CFG.WORD_BITS / 8
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_flush,
    // layer fields
    input  logic      [      15:0]                   i_out_c,
    input  logic      [SPM_AW-1:0]                   i_param_base,
    input  logic      [       1:0]                   i_act,
    input  logic                                     i_res_en,
    input  logic                                     i_esz2,             // BF16 output elements
    // jobs
    input  logic                                     i_job_valid,
    output logic                                     o_job_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // oy0 and ox0 are used by ri_vpp_addr
    input  vpp_job_t                                 i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     o_job_done,
    // accumulator banks and drain port
    input  logic      [       1:0]                   i_bank_full,
    output logic                                     o_bank_release,
    output logic                                     o_bank_release_id,
    output logic                                     o_drain_valid,
    output logic                                     o_drain_bank,
    output logic      [    EW-1:0]                   o_drain_entry,
    input  logic                                     i_drain_valid,
    input  logic      [     R-1:0][     L-1:0][31:0] i_drain_data,
    input  logic      [     R-1:0][     L-1:0]       i_drain_poison,
    // pooling reader (pool jobs take their entries from it instead of a bank)
    input  logic                                     i_pool_max,         // max pooling
    output logic                                     o_pool_start,
    input  logic                                     i_pool_ent_valid,
    output logic                                     o_pool_ent_ready,
    input  logic      [     R-1:0][     L-1:0][31:0] i_pool_ent_data,
    input  logic      [     R-1:0][     L-1:0]       i_pool_ent_poison,
    // parameter prefetch
    output logic                                     o_prm_start,
    output logic      [SPM_AW-1:0]                   o_prm_base,
    output logic      [       9:0]                   o_prm_nrec,
    input  logic                                     i_rec_valid,
    input  ch_param_t                                i_rec,
    input  logic                                     i_rec_poison,
    output logic                                     o_rec_pop,
    input  logic                                     i_prm_busy,
    output logic                                     o_prm_first,        // job at the origin
    output logic                                     o_tbl_load,
    output logic      [SPM_AW-1:0]                   o_tbl_base,
    input  logic                                     i_tbl_poison,
    // residual reader
    output logic                                     o_res_start,
    output logic      [      10:0]                   o_res_nbytes,
    input  logic      [     L-1:0]                   i_res_avail,
    input  logic                                     i_res_busy,
    // pixel addresses
    output logic                                     o_addr_start,
    input  logic                                     i_addr_done,
    input  logic      [     L-1:0][SPM_AW-1:0]       i_pix_addr,
    // row issue to the lane pipeline
    output logic                                     o_row_valid,
    output logic                                     o_row_first,
    output logic                                     o_row_last,
    output logic      [     L-1:0]                   o_lane_mask,
    output logic      [     L-1:0]                   o_comp_mask,
    output logic      [       1:0]                   o_act,
    output logic                                     o_res_en,
    output ch_param_t                                o_param,
    output logic      [     L-1:0][      31:0]       o_acc,
    output logic      [     L-1:0]                   o_poison,
    // drain-buffer parity (FIFO ID 20)
    output logic                                     o_eb_store,         // entry written
    input  logic                                     i_eb_flip_data,     // invert data parity
    input  logic                                     i_eb_flip_ctrl,     // invert ctrl parity
    output logic                                     o_eb_perr_data,     // value failed parity
    output logic                                     o_eb_perr_ctrl,     // entry fields failed
    // transpose-buffer credits and back-end status
    input  logic      [     L-1:0]                   i_credit_ret,
    input  logic                                     i_be_busy,
    output logic                                     o_busy
);

  localparam int unsigned LB = $clog2(NBY);

  typedef enum logic [1:0] {
    S_IDLE   = 2'd0,   // waiting for a job
    S_RUN    = 2'd1,   // draining entries and issuing rows
    S_FINISH = 2'd2    // all rows issued, waiting for the last write
  } state_e;

  state_e       state_r;
  state_e       state_nxt;
  logic         job_bank_r;  // fields of the job being processed
  logic   [4:0] job_npix_r;
  logic   [7:0] job_nent_r;
  logic         job_pool_r;
  logic         job_pmax_r;  // max-pooling job: bias, multiplier and shift bypassed
  logic         job_esz2_r;  // the job's output elements are BF16
  logic         job_acc;
  logic         last_issue;  // the last row of the last entry is issued this cycle
  logic         done_nxt;

  assign o_job_ready = (state_r == S_IDLE) && !i_prm_busy && !i_res_busy;
  assign job_acc     = i_job_valid && o_job_ready;

  // ------------------------------------------------------------ job sequencing
  always_comb begin
    state_nxt = state_r;
    done_nxt  = 1'b0;
    unique case (state_r)
      S_IDLE:  if (job_acc) state_nxt = S_RUN;
      S_RUN:   if (last_issue) state_nxt = S_FINISH;
      S_FINISH:
      if (!i_be_busy) begin
        state_nxt = S_IDLE;
        done_nxt  = 1'b1;
      end
      default: state_nxt = S_IDLE;
    endcase
  end

  logic done_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      done_r  <= 1'b0;
    end else if (i_flush) begin
      state_r <= S_IDLE;
      done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= done_nxt;
    end
  end
  assign o_job_done = done_r;

  always_ff @(posedge i_clk) begin
    if (job_acc) begin
      job_bank_r <= i_job.bank;
      job_npix_r <= i_job.npix;
      job_nent_r <= i_job.nent;
      job_pool_r <= i_job.pool;
      // registered with the job, so no layer input reaches the lanes' bias adders
      job_pmax_r <= i_job.pool && i_pool_max;
      job_esz2_r <= i_esz2;
    end
  end

  // Parameter records of the job: channels ch0 .. min(ch0 + 4 * nent, out_c) - 1.
  // The record count is registered at acceptance; the last channel is formed from the
  // registers one cycle later (job_ld_r), so no job input reaches ch_last_r. No row uses
  // it before then: rows wait for lanes_rdy_r, which acceptance clears and the pixel
  // addresses set no earlier than two cycles after it.
  logic [16:0] ch_end;
  logic [ 9:0] nrec;
  logic [15:0] ch_last_r;  // last channel of the job
  logic [ 9:0] nrec_r;
  logic [15:0] job_ch0_r;
  logic        job_ld_r;  // the cycle after acceptance

  assign ch_end = 17'(i_job.ch0) + 17'({i_job.nent, 2'b00});
  assign nrec = (ch_end > 17'(i_out_c)) ? 10'(i_out_c - i_job.ch0) : 10'({i_job.nent, 2'b00});
  assign o_prm_start = job_acc;
  assign o_prm_base = i_param_base + SPM_AW'({i_job.ch0, 4'h0});
  assign o_prm_nrec = nrec;
  assign o_addr_start = job_acc;
  // The first job of a command starts at the origin: it loads the table (PWL layers) and
  // refills the parameter cache.
  assign o_prm_first = (i_job.ch0 == '0) && (i_job.oy0 == '0) && (i_job.ox0 == '0);
  assign o_tbl_load = (act_e'(i_act) == ACT_PWL) && o_prm_first;
  assign o_tbl_base = i_param_base + SPM_AW'({i_out_c, 4'h0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_ld_r <= 1'b0;
    end else begin
      job_ld_r <= job_acc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_acc) begin
      job_ch0_r <= i_job.ch0;
      nrec_r    <= nrec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_ld_r) begin
      ch_last_r <= job_ch0_r + 16'(nrec_r) - 16'd1;
    end
  end

  // ------------------------------------------------------------ drain requests
  logic [8:0] req_e_r;  // next entry to request
  logic [1:0] inflight_r;  // drain requests without response
  logic [1:0] eb_cnt_r;  // entries held in the buffer
  logic       eb_wr_r;  // buffer slot of the next response
  logic       eb_rd_r;  // buffer slot being issued
  logic       entry_done;  // the current entry's last row is issued
  logic       drn_rsp;

  // The bank-full levels are registered, so no input reaches o_drain_valid in the same
  // cycle; a bank is released only after its job's last drain, and the next job of that
  // bank starts far more than a cycle later, so the delayed level is never stale.
  logic [1:0] bank_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_full_r <= '0;
    end else begin
      bank_full_r <= i_bank_full;
    end
  end

  assign o_drain_valid = (state_r == S_RUN) && !job_pool_r && bank_full_r[job_bank_r]
                      && (req_e_r < 9'(job_nent_r))
                      && ((32'(inflight_r) + 32'(eb_cnt_r)) < 2);
  assign o_drain_bank = job_bank_r;
  assign o_drain_entry = EW'(req_e_r);
  // A pool job's entries come from the pooling reader, one per free buffer slot.
  logic pool_take;
  logic ent_in;
  assign o_pool_start     = job_acc && i_job.pool;
  assign o_pool_ent_ready = (state_r == S_RUN) && job_pool_r && (eb_cnt_r < 2'd2) && !i_flush;
  assign pool_take        = o_pool_ent_ready && i_pool_ent_valid;
  assign drn_rsp          = i_drain_valid && (state_r == S_RUN) && !job_pool_r && !i_flush;
  assign ent_in           = drn_rsp || pool_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_e_r    <= '0;
      inflight_r <= '0;
      eb_cnt_r   <= '0;
      eb_wr_r    <= 1'b0;
      eb_rd_r    <= 1'b0;
    end else if (i_flush || job_acc) begin
      req_e_r    <= '0;
      inflight_r <= '0;
      eb_cnt_r   <= '0;
      eb_wr_r    <= 1'b0;
      eb_rd_r    <= 1'b0;
    end else begin
      if (o_drain_valid) begin
        req_e_r <= req_e_r + 9'd1;
      end
      inflight_r <= inflight_r + 2'(o_drain_valid) - 2'(drn_rsp);
      eb_cnt_r   <= eb_cnt_r + 2'(ent_in) - 2'(entry_done);
      if (ent_in) begin
        eb_wr_r <= !eb_wr_r;
      end
      if (entry_done) begin
        eb_rd_r <= !eb_rd_r;
      end
    end
  end

  // Two-entry buffer of drained data (datapath), with parity: one bit per value over its
  // data and poison, one bit per entry over its entry number and bank (the fields that
  // name the accumulator entry the data belongs to).
  logic [  1:0][R-1:0][L-1:0][31:0] eb_data_r;
  logic [  1:0][R-1:0][L-1:0]       eb_pois_r;
  logic [  1:0][R-1:0][L-1:0]       eb_par_r;
  logic [  1:0][  7:0]              eb_ent_r;  // entry number within the job
  logic [  1:0]                     eb_bank_r;  // accumulator bank of the job
  logic [  1:0]                     eb_cpar_r;  // control parity
  logic [  7:0]                     wr_e_r;  // entries written into the buffer in this job
  logic [R-1:0][L-1:0][ 31:0]       ent_data;
  logic [R-1:0][L-1:0]              ent_pois;
  logic [R-1:0][L-1:0]              ent_par;

  always_comb begin
    ent_data = drn_rsp ? i_drain_data : i_pool_ent_data;
    ent_pois = drn_rsp ? i_drain_poison : i_pool_ent_poison;
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        ent_par[r][p] = ^{ent_data[r][p], ent_pois[r][p]} ^ i_eb_flip_data;
      end
    end
  end
  assign o_eb_store = ent_in;

  always_ff @(posedge i_clk) begin
    if (ent_in) begin
      eb_data_r[eb_wr_r] <= ent_data;
      eb_pois_r[eb_wr_r] <= ent_pois;
      eb_par_r[eb_wr_r]  <= ent_par;
      eb_ent_r[eb_wr_r]  <= wr_e_r;
      eb_bank_r[eb_wr_r] <= job_bank_r;
      eb_cpar_r[eb_wr_r] <= ^{wr_e_r, job_bank_r} ^ i_eb_flip_ctrl;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_e_r <= '0;
    end else if (i_flush || job_acc) begin
      wr_e_r <= '0;
    end else if (ent_in) begin
      wr_e_r <= wr_e_r + 8'd1;
    end
  end

  // ------------------------------------------------------------ row issue
  logic [   1:0]         row_r;  // row within the entry
  logic [   7:0]         ent_r;  // entry being issued
  logic [  15:0]         m_r;  // channel of the row
  logic                  first_r;  // no valid row of the job issued yet
  logic                  lanes_rdy_r;  // byte lanes loaded from the pixel addresses
  logic [ L-1:0][LB-1:0] iss_lane_r;  // byte lane each pixel's next byte lands in
  logic [ L-1:0]         credit_r;  // pixel's pending word register is free
  logic [ L-1:0]         lane_mask;
  logic [ L-1:0]         comp;
  logic                  row_ok;  // channel exists (m < out_c)
  logic                  row_last;
  logic                  issue;  // a row or a bubble leaves the buffer this cycle
  logic [LB-1:0]         lane_end;  // byte lane of a word's last element

  assign row_ok   = (m_r < i_out_c);
  assign lane_end = i_esz2 ? LB'(NBY - 2) : LB'(NBY - 1);
  assign row_last = (m_r == ch_last_r);

  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      lane_mask[p] = (p < 32'(job_npix_r));
      comp[p]      = lane_mask[p] && ((iss_lane_r[p] == lane_end) || row_last);
    end
  end

  assign issue = (state_r == S_RUN) && lanes_rdy_r && (eb_cnt_r != '0)
              && (!row_ok || (i_rec_valid && (&i_res_avail) && ((comp & ~credit_r) == '0)));
  // The residual reader starts with the pixel addresses.
  assign o_res_start = (state_r == S_RUN) && i_addr_done && !lanes_rdy_r;
  assign o_res_nbytes = i_esz2 ? {nrec_r, 1'b0} : 11'(nrec_r);
  assign entry_done = issue && (row_r == 2'd3);
  assign last_issue = entry_done && (ent_r == job_nent_r - 8'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes_rdy_r <= 1'b0;
      credit_r    <= '1;
      first_r     <= 1'b0;
      row_r       <= '0;
      ent_r       <= '0;
    end else if (i_flush) begin
      lanes_rdy_r <= 1'b0;
      credit_r    <= '1;
      first_r     <= 1'b0;
      row_r       <= '0;
      ent_r       <= '0;
    end else begin
      credit_r <= (credit_r & ~((issue && row_ok) ? comp : '0)) | i_credit_ret;
      if (job_acc) begin
        lanes_rdy_r <= 1'b0;
        first_r     <= 1'b1;
        row_r       <= '0;
        ent_r       <= '0;
      end else begin
        if (state_r == S_RUN && i_addr_done) begin
          lanes_rdy_r <= 1'b1;
        end
        if (issue) begin
          row_r <= row_r + 2'd1;
          if (row_r == 2'd3) begin
            ent_r <= ent_r + 8'd1;
          end
          if (row_ok) begin
            first_r <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_acc) begin
      m_r <= i_job.ch0;
    end else if (issue) begin
      m_r <= m_r + 16'd1;
    end
    for (int unsigned p = 0; p < L; p++) begin
      if (state_r == S_RUN && i_addr_done && !lanes_rdy_r) begin
        iss_lane_r[p] <= i_pix_addr[p][LB-1:0];
      end else if (issue && row_ok) begin
        iss_lane_r[p] <= iss_lane_r[p] + (i_esz2 ? LB'(2) : LB'(1));
      end
    end
  end

  assign o_rec_pop   = issue && row_ok;
  assign o_row_valid = issue && row_ok;
  assign o_row_first = first_r;
  assign o_row_last  = row_last;
  assign o_lane_mask = lane_mask;
  assign o_comp_mask = comp;
  assign o_act       = i_act;
  // Max pooling bypasses the bias, multiplier and shift (numerics chapter, Pooling):
  // INT8 a = acc + 0, t = a * 1, q = t; BF16 f = fadd(acc, -0) = acc, then the scale.
  always_comb begin
    o_param = i_rec;
    if (job_pmax_r) begin
      o_param.bias = job_esz2_r ? 32'h8000_0000 : 32'h0;
      if (!job_esz2_r) begin
        o_param.mult  = 32'd1;
        o_param.shift = '0;
      end
    end
  end
  // Parity checks of the entry being issued: each value of the row, and the entry's
  // control field. Each field of a buffer slot reports once per entry written.
  logic [L-1:0] val_perr;
  logic         ctl_perr;
  logic [  1:0] rep_d_r;  // the slot's data error was reported
  logic [  1:0] rep_c_r;  // the slot's control error was reported

  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      val_perr[p] = ^{eb_data_r[eb_rd_r][row_r][p], eb_pois_r[eb_rd_r][row_r][p],
                      eb_par_r[eb_rd_r][row_r][p]};
    end
    ctl_perr = ^{eb_ent_r[eb_rd_r], eb_bank_r[eb_rd_r], eb_cpar_r[eb_rd_r]};
  end

  assign o_eb_perr_data = issue && row_ok && ((val_perr & lane_mask) != '0) && !rep_d_r[eb_rd_r];
  assign o_eb_perr_ctrl = issue && row_ok && ctl_perr && !rep_c_r[eb_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_d_r <= '0;
      rep_c_r <= '0;
    end else begin
      if (o_eb_perr_data) rep_d_r[eb_rd_r] <= 1'b1;
      if (o_eb_perr_ctrl) rep_c_r[eb_rd_r] <= 1'b1;
      if (ent_in) begin
        rep_d_r[eb_wr_r] <= 1'b0;
        rep_c_r[eb_wr_r] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      o_acc[p] = eb_data_r[eb_rd_r][row_r][p];
      o_poison[p] = eb_pois_r[eb_rd_r][row_r][p] | val_perr[p] | ctl_perr | i_rec_poison
                 | ((act_e'(i_act) == ACT_PWL) && i_tbl_poison);
    end
  end

  // ------------------------------------------------------------ bank release
  logic rel_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_r <= 1'b0;
    end else begin
      rel_r <= last_issue && !i_flush && !job_pool_r;
    end
  end
  assign o_bank_release    = rel_r;
  assign o_bank_release_id = job_bank_r;

  assign o_busy            = (state_r != S_IDLE) || (inflight_r != '0);
  assign o_res_en          = i_res_en;

  // ------------------------------------------------------------ parameter checks
  if (acc_entries(CFG) > 256) begin : g_bad_entries
    $error("ri_vpp_ctrl: more entries than vpp_job_t.nent can count");
  end

`ifndef SYNTHESIS
  a_job_stable :  // a flush is the only withdrawal
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_job_valid && !o_job_ready) |=> i_job_valid)
  else $error("ri_vpp_ctrl: job withdrawn before it was accepted");
  a_job_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_acc |-> (i_job.nent != '0 && 32'(i_job.nent) <= acc_entries(
      CFG
  ) && i_job.npix != '0 && 32'(i_job.npix) <= L && i_job.ch0 < i_out_c))
  else $error("ri_vpp_ctrl: job fields out of range");
  a_drain_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain_valid |-> i_bank_full[o_drain_bank])
  else $error("ri_vpp_ctrl: drain of a bank that is not full");
  a_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bank_release |-> i_bank_full[o_bank_release_id])
  else $error("ri_vpp_ctrl: release of a bank that is not full");
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drn_rsp |-> (inflight_r != '0 && eb_cnt_r < 2))
  else $error("ri_vpp_ctrl: drain response without a request or buffer room");
  a_drain_lat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_drain_valid |-> ##ACC_DRAIN_LAT (i_drain_valid || $past(
      i_flush, 1
  ) || $past(
      i_flush, 2
  )))
  else $error("ri_vpp_ctrl: drain response not ACC_DRAIN_LAT cycles after its request");
  a_eb_fields :  // the control field names the entry being issued
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (issue && row_ok && !ctl_perr) |-> (eb_ent_r[eb_rd_r] == ent_r
      && eb_bank_r[eb_rd_r] == job_bank_r))
  else $error("ri_vpp_ctrl: drain-buffer entry issued out of order");
  a_credit_ret :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (i_credit_ret & credit_r) == '0)
  else $error("ri_vpp_ctrl: credit returned for a pixel that holds its credit");
  a_last_ready :  // no row before the job's last channel is registered
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_ld_r |-> !lanes_rdy_r)
  else $error("ri_vpp_ctrl: row issue possible before ch_last_r is loaded");
`endif

endmodule
