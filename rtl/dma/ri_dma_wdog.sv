// ri_dma_wdog: response watchdogs of the AXI manager and the abort drain timer.
// One timer per AXI ID (fetch, load 0, load 1, completion, store): it runs while the ID
// has bursts outstanding and restarts when one of them completes (last R beat or B), so
// it measures how long the oldest outstanding burst of the ID has gone without a
// response. When it reaches the read or write limit (0 = off) the ID reports one
// TIMEOUT, then stays quiet until its next completion. Reports queue as one pending bit
// per ID and leave one per cycle (o_to_*, one-cycle pulse, lowest ID index first).
// Drain: while i_abort is high and the engine is not idle a counter runs; past
// drain_limit (0 = off) o_hung rises and stays high until reset.
module ri_dma_wdog
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter int unsigned                        NID = 5,
    parameter int unsigned                        NRD = 3,  // IDs 0..NRD-1 are reads
    parameter logic        [NID-1:0][AXI_IDW-1:0] IDS = '0
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  csr_t                           i_csr,
    // per-ID outstanding state
    input  logic [    NID-1:0]             i_busy,
    input  logic [    NID-1:0]             i_done,
    input  logic [    NID-1:0][AXI_AW-1:0] i_addr,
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

  logic [NID-1:0][    TW-1:0] timer_r;
  logic [NID-1:0]             fired_r;
  logic [NID-1:0]             fire;
  logic [NID-1:0]             pend_r;
  logic [NID-1:0]             pend_clr;
  logic [NID-1:0][AXI_AW-1:0] pend_addr_r;
  logic [ TW-1:0]             drain_r;
  logic                       hung_r;

  // ---------------------------------------------------------------- per-ID timers
  always_comb begin
    for (int i = 0; i < NID; i++) begin
      logic [TW-1:0] lim;
      lim     = (i < NRD) ? i_csr.wdog_rd_limit : i_csr.wdog_wr_limit;
      fire[i] = i_busy[i] && !i_done[i] && !fired_r[i] && (lim != '0) && (timer_r[i] >= lim);
    end
  end

  logic [NID-1:0][TW-1:0] timer_nxt;
  logic [NID-1:0]         fired_nxt;

  always_comb begin
    for (int i = 0; i < NID; i++) begin
      timer_nxt[i] = timer_r[i];
      fired_nxt[i] = fired_r[i] || fire[i];
      if (!i_busy[i] || i_done[i]) begin
        timer_nxt[i] = '0;
        fired_nxt[i] = 1'b0;
      end else if (!fired_r[i]) begin
        timer_nxt[i] = timer_r[i] + TW'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= '0;
      fired_r <= '0;
    end else begin
      timer_r <= timer_nxt;
      fired_r <= fired_nxt;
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
  assign unused_csr = ^{i_csr};

`ifndef SYNTHESIS
  a_pend_onehot_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pend_clr));
  a_hung_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hung |=> o_hung);
  a_fire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire != '0 |=> (fire & $past(
      fire
  )) == '0);
`endif

endmodule
