// ri_dma_wdog: response watchdogs of the AXI manager and the abort drain timer.
// Per AXI ID (fetch, load 0, load 1, completion, store) a FIFO holds the issue time of
// every outstanding burst (a free-running cycle count taken at the AR or AW grant, when
// the outstanding counter increments). AXI returns the bursts of one ID in order, so the
// head is the ID's oldest burst and its age, now minus its issue time, bounds the age of
// every burst of the ID. When that age reaches the read or write limit (0 = off) the ID
// reports one TIMEOUT, then stays quiet until its oldest burst completes (last R beat or
// B); the next burst then becomes the oldest and reports in turn when it is over the
// limit, so every burst outstanding longer than the limit is reported. The age and its
// compare with the limit are one registered stage: a report leaves 2 cycles after the
// age reaches the limit. Reports queue
// as one pending bit per ID and leave one per cycle (o_to_*, one-cycle pulse, lowest ID
// index first). Parity (FIFO ID 33): each issue time carries one even-parity bit, inverted
// by i_flip on the lowest-index push of the cycle; a failing head is never compared (no
// TIMEOUT for its burst) and pulses o_par_err once. Drain: while i_abort is high and the
// engine is not idle a counter runs; past drain_limit (0 = off) o_hung rises until reset.
module ri_dma_wdog
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter int unsigned                        NID    = 5,
    parameter int unsigned                        NRD    = 3,   // IDs 0..NRD-1 are reads
    parameter logic        [NID-1:0][AXI_IDW-1:0] IDS    = '0,
    parameter int unsigned                        MAX_RD = 16,  // outstanding per read ID
    parameter int unsigned                        MAX_WR = 16   // outstanding per write ID
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  csr_t                           i_csr,
    // per-ID outstanding state
    input  logic [    NID-1:0]             i_busy,      // the ID has bursts outstanding
    input  logic [    NID-1:0]             i_issue,     // a burst of the ID was granted
    input  logic [    NID-1:0]             i_done,      // the ID's oldest burst completed
    input  logic [    NID-1:0][AXI_AW-1:0] i_addr,
    // issue-time parity: injection flip of the next push, push strobe, error (pulse)
    input  logic                           i_flip,
    output logic                           o_push,
    output logic                           o_par_err,
    // timeout reports
    output logic                           o_to_valid,
    output logic [AXI_IDW-1:0]             o_to_id,
    output logic                           o_to_write,
    output logic [ AXI_AW-1:0]             o_to_addr,
    // abort drain
    input  logic                           i_abort,
    input  logic                           i_idle,
    output logic                           o_hung
);

  localparam int unsigned TW = 32;

  logic [ TW-1:0]             now_r;  // free-running cycle count (issue time stamps)
  logic [NID-1:0][    TW-1:0] head_ts;  // issue time of the oldest burst per ID
  logic [NID-1:0]             head_valid;
  logic [NID-1:0]             head_bad;  // the oldest burst's issue time fails its parity
  logic [NID-1:0]             bad_rep_r;  // the failing head was reported
  logic [NID-1:0]             flip;  // the push of FIFO i takes the injection flip
  logic [NID-1:0]             over_r;  // the oldest burst's age has reached its limit
  logic [NID-1:0]             age_valid_r;  // age_r belongs to the current oldest burst
  logic [NID-1:0]             fired_r;
  logic [NID-1:0]             fire;
  logic [NID-1:0]             pend_r;
  logic [NID-1:0]             pend_clr;
  logic [NID-1:0][AXI_AW-1:0] pend_addr_r;
  logic [ TW-1:0]             drain_r;
  logic                       hung_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + TW'(1);
    end
  end

  // ---------------------------------------------------------------- issue-time FIFOs
  // Pushed at the grant, popped at the completion of the oldest burst; the outstanding
  // counters of the manager bound the depth (asserted by the FIFO's push ready). Each
  // entry is {parity, issue time}; the head's parity is checked while it is the oldest.
  always_comb begin
    flip = '0;
    for (int i = NID - 1; i >= 0; i--) begin
      if (i_issue[i]) begin
        flip    = '0;
        flip[i] = i_flip;
      end
    end
  end

  for (genvar i = 0; i < NID; i++) begin : g_ts
    localparam int unsigned DEPTH = (i < NRD) ? MAX_RD : MAX_WR;
    localparam int unsigned TCW = $clog2(DEPTH + 1);
    logic           ts_ready;
    logic [TCW-1:0] ts_count;
    logic           ts_perr;
    logic           ts_par;

    ri_fifo #(
        .WIDTH (TW + 1),
        .DEPTH (DEPTH),
        .PARITY(1'b0)
    ) u_ts_q (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(i_issue[i]),
        .o_push_ready(ts_ready),
        .i_push_data ({(^now_r) ^ flip[i], now_r}),
        .o_pop_valid (head_valid[i]),
        .i_pop_ready (i_done[i]),
        .o_pop_data  ({ts_par, head_ts[i]}),
        .o_count     (ts_count),
        .o_parity_err(ts_perr)
    );

    assign head_bad[i] = head_valid[i] && (ts_par ^ (^head_ts[i]));

    logic unused_ts;
    assign unused_ts = ^{ts_count, ts_perr};

`ifndef SYNTHESIS
    a_ts_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue[i] |-> ts_ready);
    a_ts_pop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done[i] |-> head_valid[i]);
    a_ts_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid[i] == i_busy[i]);
`endif
  end

  // A failing head is reported once; the flag clears when the burst completes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_rep_r <= '0;
    end else begin
      bad_rep_r <= (bad_rep_r | head_bad) & ~i_done;
    end
  end

  assign o_push    = |i_issue;
  assign o_par_err = (head_bad & ~bad_rep_r) != '0;

  // ---------------------------------------------------------------- per-ID ages
  // Stage 1: age of the oldest burst (one subtraction) against the limit, registered (a
  // subtraction and a compare, about two adder levels). Stage 2: the report decision. A
  // completion invalidates the registered compare, since the next burst becomes the
  // oldest.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NID; i++) begin
      logic [TW-1:0] age;
      logic [TW-1:0] lim;
      age = now_r - head_ts[i];  // modulo 2^TW, as the time stamps
      lim = (i < NRD) ? i_csr.wdog_rd_limit : i_csr.wdog_wr_limit;
      over_r[i] <= (age >= lim);
    end
  end

  always_comb begin
    for (int i = 0; i < NID; i++) begin
      logic [TW-1:0] lim;
      lim = (i < NRD) ? i_csr.wdog_rd_limit : i_csr.wdog_wr_limit;
      fire[i] = age_valid_r[i] && head_valid[i] && !head_bad[i] && !i_done[i] && !fired_r[i] &&
                (lim != '0) && over_r[i];
    end
  end

  logic [NID-1:0] fired_nxt;
  logic [NID-1:0] age_valid_nxt;

  always_comb begin
    for (int i = 0; i < NID; i++) begin
      fired_nxt[i]     = fired_r[i] || fire[i];
      age_valid_nxt[i] = head_valid[i] && !i_done[i];
      if (i_done[i]) begin
        fired_nxt[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fired_r     <= '0;
      age_valid_r <= '0;
    end else begin
      fired_r     <= fired_nxt;
      age_valid_r <= age_valid_nxt;
    end
  end

  // ---------------------------------------------------------------- report queue
  always_comb begin
    pend_clr = '0;
    for (int i = NID - 1; i >= 0; i--) begin
      if (pend_r[i]) begin
        pend_clr    = '0;
        pend_clr[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r     <= '0;
      o_to_valid <= 1'b0;
    end else begin
      pend_r     <= (pend_r & ~pend_clr) | fire;
      o_to_valid <= |pend_clr;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NID; i++) begin
      if (fire[i]) begin
        pend_addr_r[i] <= i_addr[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NID; i++) begin
      if (pend_clr[i]) begin
        o_to_id    <= IDS[i];
        o_to_write <= (i >= NRD);
        o_to_addr  <= pend_addr_r[i];
      end
    end
  end

  // ---------------------------------------------------------------- abort drain
  logic [TW-1:0] drain_nxt;
  logic          hung_nxt;

  always_comb begin
    drain_nxt = drain_r;
    if (!i_abort || i_idle) begin
      drain_nxt = '0;
    end else if (drain_r != '1) begin
      drain_nxt = drain_r + TW'(1);
    end
    hung_nxt = hung_r || (i_abort && !i_idle && (i_csr.drain_limit != '0)
                          && (drain_r >= i_csr.drain_limit));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= '0;
      hung_r  <= 1'b0;
    end else begin
      drain_r <= drain_nxt;
      hung_r  <= hung_nxt;
    end
  end

  assign o_hung = hung_r;

  logic unused_csr;
  assign unused_csr = ^{i_csr, i_busy};

`ifndef SYNTHESIS
  a_pend_onehot_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pend_clr));
  a_hung_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hung |=> o_hung);
  a_fire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire != '0 |=> (fire & $past(
      fire
  )) == '0);
  // A failing issue time is never compared.
  a_bad_no_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fire & head_bad) == '0);
  // Only an ID with an outstanding burst reports.
  a_fire_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fire & ~i_busy) == '0);
`endif

endmodule
