// ri_fv_spm_arb: proof harness of the scratchpad bank arbiter (ri_spm_arb) with its
// starvation counters (ri_spm_starve), both unmodified, for one bank served by all nine
// requesters. The harness models the rest of the bank as the scratchpad chapter states
// it: a request is eligible while the bank is available; a granted write with a partial
// sub-word (i_partial) keeps the bank unavailable for the next three cycles; the
// write-back queue may take any cycle from requesters that are not promoted (i_wb_force).
// Environment (assumed): a request stays unchanged until it is granted; the starvation
// limit may change in any cycle.
// Properties: at most one grant; no grant without an eligible request; a promoted
// requester wins over every requester that is not promoted; without promotion the grant
// follows the fixed priority table, or is withheld for a forced write-back; an eligible
// request with nothing withholding the cycle is granted; every wait ends within the
// specification's bound (largest starve_limit seen during the wait) + 35 cycles. The
// bound is proved (FV_WAIT) for one requester of any index, i_trk, with helper invariants
// on the starvation counter and the round-robin pointer.
// Proof properties (FORMAL defined) are single boolean expressions on harness state; the
// same properties follow as concurrent SVA for simulation.
// Latency: grant combinational from the requests. Handshake: the grant is the ready.
module ri_fv_spm_arb
  import ri_pkg::*;
#(
    localparam int unsigned N      = SPM_REQS,
    localparam int unsigned IDX_W  = $clog2(N),
    localparam int unsigned LIM_W  = 8,          // width of starve_limit
    localparam int unsigned WAIT_W = 9           // harness wait counter, above limit + 35
) (
    input  logic             i_clk,       // clock
    input  logic             i_rst_n,     // synchronous reset, active low
    // requesters of the bank
    input  logic [    N-1:0] i_valid,     // request valid (addresses this bank)
    input  logic [    N-1:0] i_partial,   // request is a write with a partial sub-word
    // bank state and control
    input  logic             i_wb_force,  // write-back queue full: take the cycle
    input  logic [LIM_W-1:0] i_limit,     // starve_limit
    input  logic [IDX_W-1:0] i_trk,       // requester whose wait the proof follows
    // grant
    output logic [    N-1:0] o_grant      // requester granted (its ready)
);

  // The scratchpad chapter's bound: starve_limit + B + (N - 1) * (1 + B), B = 3.
  localparam int unsigned RMW_BUSY = 3;
  localparam int unsigned WAIT_EXTRA = 35;
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;

  // ------------------------------------------------------------ bank model
  logic [      1:0] busy_r;  // cycles the bank stays unavailable
  logic [      1:0] busy_nxt;
  logic             bank_avail;
  logic [    N-1:0] elig;
  logic [    N-1:0] promoted;
  logic [    N-1:0] elig_prom;
  logic             any_prom;
  logic [IDX_W-1:0] grant_idx;

  assign bank_avail = (busy_r == '0);
  assign elig       = i_valid & {N{bank_avail}};
  assign elig_prom  = elig & promoted;
  assign any_prom   = (elig_prom != '0);

  always_comb begin
    busy_nxt = busy_r;
    if ((o_grant & i_partial) != '0) begin
      busy_nxt = 2'(RMW_BUSY);
    end else if (busy_r != '0) begin
      busy_nxt = busy_r - 2'd1;
    end
  end

  // ------------------------------------------------------------ designs under proof
  ri_spm_starve #(
      .N    (N),
      .CNT_W(LIM_W)
  ) u_starve (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid),
      .i_ready   (o_grant),
      .i_limit   (i_limit),
      .o_promoted(promoted)
  );

  ri_spm_arb u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (elig),
      .i_promoted (promoted),
      .i_wb_force (i_wb_force),
      .o_grant    (o_grant),
      .o_grant_idx(grant_idx)
  );

  // ------------------------------------------------------------ reference priority
  // Fixed priority table of the scratchpad chapter, highest first.
  logic [N-1:0] exp_fixed;

  always_comb begin
    exp_fixed = '0;
    if (elig[SPM_P_WVAL0]) begin
      exp_fixed[SPM_P_WVAL0] = 1'b1;
    end else if (elig[SPM_P_WVAL1]) begin
      exp_fixed[SPM_P_WVAL1] = 1'b1;
    end else if (elig[SPM_P_WMETA]) begin
      exp_fixed[SPM_P_WMETA] = 1'b1;
    end else if (elig[SPM_P_WIN]) begin
      exp_fixed[SPM_P_WIN] = 1'b1;
    end else if (elig[SPM_P_VPP_RD]) begin
      exp_fixed[SPM_P_VPP_RD] = 1'b1;
    end else if (elig[SPM_P_VPP_WR]) begin
      exp_fixed[SPM_P_VPP_WR] = 1'b1;
    end else if (elig[SPM_P_DMA_WR]) begin
      exp_fixed[SPM_P_DMA_WR] = 1'b1;
    end else if (elig[SPM_P_DMA_RD]) begin
      exp_fixed[SPM_P_DMA_RD] = 1'b1;
    end else if (elig[SPM_P_SCRUB]) begin
      exp_fixed[SPM_P_SCRUB] = 1'b1;
    end
  end

  // ------------------------------------------------------------ environment history
  logic [N-1:0] wait_q;  // requester waited in the previous cycle
  logic [N-1:0] partial_q;
  logic         hold_ok;  // every waiting request is still offered, unchanged

  assign hold_ok = ((wait_q & ~i_valid) == '0) && (((i_partial ^ partial_q) & wait_q) == '0);

  // ------------------------------------------------------------ wait counters
  // wait_r: consecutive waiting cycles before this one; lim_r: largest starve_limit seen
  // in them. lim_cur includes the current cycle.
  logic [N-1:0][WAIT_W-1:0] wait_r;
  logic [N-1:0][WAIT_W-1:0] wait_nxt;
  logic [N-1:0][ LIM_W-1:0] lim_r;
  logic [N-1:0][ LIM_W-1:0] lim_nxt;
  logic [N-1:0][ LIM_W-1:0] lim_cur;
  logic [N-1:0]             waiting;
  logic [N-1:0]             wait_ok;

  always_comb begin
    for (int unsigned k = 0; k < N; k++) begin
      waiting[k] = i_valid[k] && !o_grant[k];
      if (wait_r[k] == '0 || i_limit > lim_r[k]) begin
        lim_cur[k] = i_limit;
      end else begin
        lim_cur[k] = lim_r[k];
      end
      wait_nxt[k] = '0;
      lim_nxt[k]  = '0;
      if (waiting[k]) begin
        wait_nxt[k] = (wait_r[k] == WAIT_MAX) ? WAIT_MAX : wait_r[k] + 1'b1;
        lim_nxt[k]  = lim_cur[k];
      end
      wait_ok[k] = !waiting[k] || ((WAIT_W + 1)'(wait_r[k]) <
                                   (WAIT_W + 1)'(lim_cur[k]) + (WAIT_W + 1)'(WAIT_EXTRA));
    end
  end

  // ------------------------------------------------------------ registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= '0;
      wait_q    <= '0;
      partial_q <= '0;
      wait_r    <= '0;
      lim_r     <= '0;
    end else begin
      busy_r    <= busy_nxt;
      wait_q    <= waiting;
      partial_q <= i_partial;
      wait_r    <= wait_nxt;
      lim_r     <= lim_nxt;
    end
  end

  // ------------------------------------------------------------ proof properties
`ifdef FORMAL
  logic             fv_init_r = 1'b1;
  logic [IDX_W-1:0] trk_q;
  always_ff @(posedge i_clk) begin
    fv_init_r <= 1'b0;
    trk_q     <= i_trk;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !fv_init_r || !i_rst_n);
  m_hold :
  assume property (@(posedge i_clk) !i_rst_n || hold_ok);

`ifndef FV_WAIT
  p_onehot :
  assert property (@(posedge i_clk) !i_rst_n || (o_grant & (o_grant - 1'b1)) == '0);
  p_grant_elig :
  assert property (@(posedge i_clk) !i_rst_n || (o_grant & ~elig) == '0);
  p_prom_first :
  assert property (@(posedge i_clk) !i_rst_n || !any_prom || (o_grant & elig_prom) != '0);
  p_prom_only :
  assert property (@(posedge i_clk) !i_rst_n || !any_prom || (o_grant & ~promoted) == '0);
  p_fixed_prio :
  assert property (@(posedge i_clk) !i_rst_n || any_prom || i_wb_force || o_grant == exp_fixed);
  p_wb_force :
  assert property (@(posedge i_clk) !i_rst_n || any_prom || !i_wb_force || o_grant == '0);
  p_work :
  assert property (@(posedge i_clk)
    !i_rst_n || elig == '0 || (i_wb_force && !any_prom) || o_grant != '0);

`else
  // Bounded wait of one requester, i_trk, any index held for the whole trace.
  m_trk_stable :
  assume property (@(posedge i_clk) fv_init_r || i_trk == trk_q);
  m_trk_range :
  assume property (@(posedge i_clk) 32'(i_trk) < N);
  p_bounded_wait :
  assert property (@(posedge i_clk) !i_rst_n || wait_ok[i_trk]);

  // Helper invariants, proved with the bound (they make it inductive). While the tracked
  // requester is promoted, its remaining wait is at most the busy cycles plus four cycles
  // (a grant and a read-modify-write) per requester between the round-robin pointer and
  // it, so its wait so far plus that remainder stays within the bound.
  logic [IDX_W-1:0] rr_ptr;
  logic [IDX_W-1:0] rr_ahead;  // requesters the round-robin may still grant first
  logic [LIM_W-1:0] trk_cnt_exp;
  logic [     11:0] trk_budget;

  always_comb begin
    rr_ptr = '0;
    for (int unsigned k = 0; k < N; k++) begin
      if (u_arb.u_rr.prio_r[k]) begin
        rr_ptr = IDX_W'(k);
      end
    end
    rr_ahead    = (i_trk >= rr_ptr) ? i_trk - rr_ptr : i_trk + IDX_W'(N) - rr_ptr;
    trk_cnt_exp = (wait_r[i_trk] > WAIT_W'(255)) ? 8'd255 : wait_r[i_trk][LIM_W-1:0];
    trk_budget  = 12'(wait_r[i_trk]) + 12'(busy_r) + 12'(rr_ahead) * 12'(1 + RMW_BUSY);
  end

  p_rr_onehot :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_arb.u_rr.prio_r != '0 &&
                 (u_arb.u_rr.prio_r & (u_arb.u_rr.prio_r - 1'b1)) == '0));
  p_trk_count :
  assert property (@(posedge i_clk) !i_rst_n || u_starve.wait_cnt_r[i_trk] == trk_cnt_exp);
  p_trk_budget :
  assert property (@(posedge i_clk)
    !i_rst_n || !(i_valid[i_trk] && promoted[i_trk]) ||
    trk_budget <= 12'(lim_cur[i_trk]) + 12'(WAIT_EXTRA));
`endif  c_long_wait :
  cover property (@(posedge i_clk)
    i_rst_n && waiting[SPM_P_SCRUB] && (WAIT_W + 1)'(wait_r[SPM_P_SCRUB]) ==
    (WAIT_W + 1)'(lim_cur[SPM_P_SCRUB]) + (WAIT_W + 1)'(WAIT_EXTRA - 1));
  c_prom_grant :
  cover property (@(posedge i_clk) i_rst_n && any_prom && (elig_prom != elig));
`endif

  // ------------------------------------------------------------ simulation SVA
`ifndef SYNTHESIS
  int unsigned sva_fails = 0;  // failed assertions, read by the simulation driver

  function automatic void fail(input string what);
    sva_fails++;
    $display("%0t SVA FAIL ri_fv_spm_arb: %s", $time, what);
  endfunction

  e_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid & ~o_grant) != '0 |=> ((($past(
      i_valid & ~o_grant
  )) & ~i_valid) == '0))
  else fail("a waiting request was withdrawn");
  e_hold_kind :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid & ~o_grant) != '0 |=> ((($past(
      i_valid & ~o_grant
  )) & (i_partial ^ $past(
      i_partial
  ))) == '0))
  else fail("a waiting request changed");

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else fail("more than one grant");
  a_grant_elig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant != '0 |-> (o_grant & elig) == o_grant)
  else fail("grant without an eligible request");
  a_prom_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_prom |-> (o_grant & elig_prom) != '0)
  else fail("promoted requester passed over");
  a_prom_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_prom |-> (o_grant & ~promoted) == '0)
  else fail("requester not promoted won over a promoted one");
  a_fixed_prio :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !any_prom && !i_wb_force |-> o_grant == exp_fixed)
  else fail("grant differs from the fixed priority table");
  a_wb_force :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !any_prom && i_wb_force |-> o_grant == '0)
  else fail("forced write-back cycle granted to a requester");
  a_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    elig != '0 && (any_prom || !i_wb_force) |-> o_grant != '0)
  else fail("eligible requests without a grant");
  a_rmw_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & i_partial) != '0 |=> o_grant == '0 ##1 o_grant == '0 ##1 o_grant == '0)
  else fail("grant while the bank is busy with a read-modify-write");
  for (genvar k = 0; k < N; k++) begin : g_sva_wait
    a_bounded_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[k] && !o_grant[k] |->
      (WAIT_W + 1)'(wait_r[k]) < (WAIT_W + 1)'(lim_cur[k]) + (WAIT_W + 1)'(WAIT_EXTRA))
    else fail($sformatf("requester %0d waited beyond starve_limit + 35", k));
  end
`endif

endmodule
