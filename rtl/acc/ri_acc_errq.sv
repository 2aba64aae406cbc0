// ri_acc_errq: uncorrectable-error report queue of the accumulator. The update path
// (partial words), the INT4 fold (sum words) and the drain path can each find an
// uncorrectable entry in a cycle; o_err carries one report per cycle. Order: the oldest
// queued report, then the update path, the fold, the drain path; the first leaves on
// o_err (registered), the others enter the queue (DEPTH entries). o_hold (a register) is
// high while more than HOLD_THR reports are queued: the group issuer stops (no group
// enters once o_hold was high in each of the HOLD_LAT cycles before), so the queue holds
// every report of the groups in flight and of the drain beside them and never overflows
// (a_no_drop). A report that found the queue full would be dropped, the newest kept one
// carrying the lost flag (info[16]); the hold rules it out. The queue is internal FIFO
// FID_ACC_ERRQ: one control field with an even parity bit per entry; INJ_FIFO naming it
// flips the stored parity of the next write (every write with inj_every); an entry read
// with bad parity leaves as ERR_FIFO_CTRL (source ACC, address and detail 0). A flush
// does not clear the queue. o_err_drain marks a report of the drain path.
// Latency: one cycle without contention; a queued report waits one cycle per older one.
module ri_acc_errq
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG      = CFG_VISION,
    parameter  int unsigned DEPTH    = 32,
    parameter  int unsigned HOLD_LAT = 6,                // issuer's reaction to o_hold
    localparam int unsigned EW       = acc_entry_w(CFG)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // injection (register fields, decoded by the caller)
    input  logic                   i_inj_arm,
    input  logic                   i_inj_every,
    input  logic                   i_inj_sel,    // INJ_FIFO, this FIFO, control field
    output logic                   o_inj_done,   // a single-shot injection was applied
    // reports of the two read paths
    input  logic                   i_upd_v,
    input  logic                   i_upd_bank,
    input  logic     [     EW-1:0] i_upd_entry,
    input  logic     [ACC_CHK-1:0] i_upd_syn,
    input  logic     [        7:0] i_upd_idx,
    input  logic                   i_sum_v,
    input  logic                   i_sum_bank,
    input  logic     [     EW-1:0] i_sum_entry,
    input  logic     [ACC_CHK-1:0] i_sum_syn,
    input  logic     [        7:0] i_sum_idx,
    input  logic                   i_drn_v,
    input  logic                   i_drn_bank,
    input  logic     [     EW-1:0] i_drn_entry,
    input  logic     [ACC_CHK-1:0] i_drn_syn,
    input  logic     [        7:0] i_drn_idx,
    // report out
    output err_evt_t               o_err,
    output logic                   o_err_drain,  // o_err is a drain-path report
    output logic                   o_hold,       // queue lacks room: hold the issue of groups
    output logic                   o_busy        // a report is queued or on o_err
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned LOST_BIT = 16;  // info bit of the lost flag
  localparam int unsigned NIN = 3;  // report sources
  // Reports that can still arrive once o_hold is up, beyond the drain reports (at most one
  // a cycle, matched by the report leaving): each group that enters in the HOLD_LAT cycles
  // after it, or that entered up to UPD_RPT (FOLD_RPT) cycles before, gives at most one
  // update (fold) report. Its port cycle to the update decode is at most 4 cycles (BF16:
  // PRE + U - 1), to the fold decode at most 9 (PRE + 7). The count rises by at most two a
  // cycle (three reports enter, one leaves), so it is at most HOLD_THR + 2 when o_hold
  // rises, and at most HOLD_THR + 2 + INFL while it stays up.
  localparam int unsigned UPD_RPT = 4;
  localparam int unsigned FOLD_RPT = 9;
  localparam int unsigned INFL = 2 * HOLD_LAT + UPD_RPT + FOLD_RPT;
  localparam int unsigned HOLD_THR = DEPTH - INFL - 2;

  typedef struct packed {
    logic               drn;    // found by the drain path
    logic               bank;
    logic [EW-1:0]      entry;
    logic [ACC_CHK-1:0] syn;
    logic [7:0]         idx;
  } rpt_t;

  typedef struct packed {
    logic lost;  // later reports were dropped
    rpt_t rpt;
  } ent_t;

  localparam int unsigned ENT_W = $bits(ent_t);

  ent_t [DEPTH-1:0] q_r;
  logic [DEPTH-1:0] qpar_r;
  logic [PTR_W-1:0] head_r;
  logic [CNT_W-1:0] cnt_r;

  rpt_t [  NIN-1:0] cand;  // this cycle's reports, in order
  logic [  NIN-1:0] cand_v;

  assign cand[0] = '{
          drn: 1'b0,
          bank: i_upd_bank,
          entry: i_upd_entry,
          syn: i_upd_syn,
          idx: i_upd_idx
      };
  assign cand[1] = '{
          drn: 1'b0,
          bank: i_sum_bank,
          entry: i_sum_entry,
          syn: i_sum_syn,
          idx: i_sum_idx
      };
  assign cand[2] = '{
          drn: 1'b1,
          bank: i_drn_bank,
          entry: i_drn_entry,
          syn: i_drn_syn,
          idx: i_drn_idx
      };
  assign cand_v = {i_drn_v, i_sum_v, i_upd_v};

  // ------------------------------------------------------------ selection
  logic           h_v;  // a queued report leaves this cycle
  ent_t           h;
  logic           h_bad;  // its parity fails
  logic           out_v;
  ent_t           out;
  logic [NIN-1:0] push_v;  // reports that enter the queue, in order (a prefix)
  rpt_t [NIN-1:0] push;
  logic [NIN-1:0] keep;  // ... that find room (a prefix of push_v)
  logic [NIN-1:0] lost;  // lost flag of each pushed entry
  logic           drop;  // a report finds the queue full

  assign h_v   = (cnt_r != '0);
  assign h     = q_r[head_r];
  assign h_bad = h_v && ((^h) != qpar_r[head_r]);

  // The queue head leaves first; otherwise the first report of the cycle. The others are
  // packed, in order, into the pushes.
  always_comb begin
    logic                     taken;
    logic [$clog2(NIN+1)-1:0] n;
    out    = '0;
    out_v  = h_v;
    push_v = '0;
    push   = '0;
    taken  = h_v;
    n      = '0;
    if (h_v) begin
      out = h;
    end
    for (int unsigned k = 0; k < NIN; k++) begin
      if (cand_v[k]) begin
        if (!taken) begin
          out.rpt = cand[k];
          out_v   = 1'b1;
          taken   = 1'b1;
        end else begin
          push[n]   = cand[k];
          push_v[n] = 1'b1;
          n         = n + 1'b1;
        end
      end
    end
  end

  // Room: the entry that leaves frees its slot in the same cycle.
  always_comb begin
    logic [CNT_W:0] room;
    room = (CNT_W + 1)'(DEPTH) - (CNT_W + 1)'(cnt_r) + (CNT_W + 1)'(h_v);
    drop = 1'b0;
    for (int unsigned k = 0; k < NIN; k++) begin
      keep[k] = push_v[k] && (room >= (CNT_W + 1)'(k + 1));
      drop    = drop || (push_v[k] && !keep[k]);
    end
    // The newest kept entry of the cycle carries the flag. A drop needs a full queue,
    // which always has an entry leaving, so the first push is kept.
    for (int unsigned k = 0; k < NIN; k++) begin
      lost[k] = drop && keep[k] && ((k == NIN - 1) || !keep[(k+1)%NIN]);
    end
  end

  // ------------------------------------------------------------ injection
  logic inj_used_r;
  logic inj_apply;
  logic inj_done_r;

  assign inj_apply = keep[0] && i_inj_arm && i_inj_sel && (i_inj_every || !inj_used_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_used_r <= 1'b0;
      inj_done_r <= 1'b0;
    end else begin
      inj_done_r <= inj_apply;
      if (!i_inj_arm) begin
        inj_used_r <= 1'b0;
      end else if (inj_apply && !i_inj_every) begin
        inj_used_r <= 1'b1;
      end
    end
  end
  assign o_inj_done = inj_done_r;

  // ------------------------------------------------------------ queue
  logic [  NIN-1:0][PTR_W-1:0] wp;
  ent_t [  NIN-1:0]            wq;
  logic [CNT_W-1:0]            cnt_nxt;

  assign cnt_nxt = cnt_r - CNT_W'(h_v) + CNT_W'($countones(keep));

  for (genvar k = 0; k < NIN; k++) begin : g_wp
    assign wp[k] = head_r + PTR_W'(cnt_r) + PTR_W'(k);
    assign wq[k] = '{lost: lost[k], rpt: push[k]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      cnt_r  <= '0;
    end else begin
      head_r <= head_r + PTR_W'(h_v);
      cnt_r  <= cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < NIN; k++) begin
      if (keep[k]) begin
        q_r[wp[k]]    <= wq[k];
        qpar_r[wp[k]] <= (^wq[k]) ^ ((k == 0) && inj_apply);
      end
    end
  end


  // ------------------------------------------------------------ hold
  logic hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= (cnt_nxt > CNT_W'(HOLD_THR));
    end
  end
  assign o_hold = hold_r;

  // ------------------------------------------------------------ report register
  err_evt_t err_nxt;
  err_evt_t err_r;
  logic     err_drn_r;

  always_comb begin
    err_nxt       = '0;
    err_nxt.valid = out_v;
    if (h_bad) begin
      err_nxt.cls = ERR_FIFO_CTRL;
      err_nxt.src = SRC_ACC;
    end else begin
      err_nxt.cls            = ERR_ACC_UE;
      err_nxt.src            = SRC_ACC;
      err_nxt.addr           = AXI_AW'({out.rpt.bank, out.rpt.entry});
      err_nxt.info[7:0]      = out.rpt.idx;
      err_nxt.info[15:8]     = 8'(out.rpt.syn);
      err_nxt.info[LOST_BIT] = out.lost;
    end
    if (!out_v) begin
      err_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r     <= '0;
      err_drn_r <= 1'b0;
    end else begin
      err_r     <= err_nxt;
      err_drn_r <= out_v && out.rpt.drn;
    end
  end
  assign o_err       = err_r;
  assign o_err_drain = err_drn_r;
  // Busy until the last report has left o_err: a unit's idle then follows its last
  // report by a cycle, so the command processor has classified it before it hands over
  // the command's record.
  assign o_busy      = h_v || err_r.valid;

  // ------------------------------------------------------------ parameter checks
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("ri_acc_errq: DEPTH must be a power of two >= 2");
  end
  if (DEPTH < INFL + 3) begin : g_bad_hold
    $error("ri_acc_errq: DEPTH too small for the reports in flight behind o_hold");
  end
  if (ENT_W + 1 > 64) begin : g_bad_width
    $error("ri_acc_errq: queue entry too wide");
  end

`ifndef SYNTHESIS
  // Reference queue: every report not dropped leaves in arrival order (update, fold,
  // drain within a cycle), with its address and detail; the reports dropped are the last
  // of their cycle (the first always has room), so the reference keeps the first
  // (reports of the cycle - reports dropped) of them.
  rpt_t sva_q   [$];
  rpt_t sva_exp;
  int   sva_n;
  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_q.delete();
    end else begin
      sva_n = $countones(cand_v) - $countones(push_v & ~keep);
      for (int k = 0; k < NIN; k++) begin
        if (cand_v[k] && sva_n > 0) begin
          sva_q.push_back(cand[k]);
          sva_n--;
        end
      end
      if (out_v) begin
        sva_exp = sva_q.pop_front();
        if (!h_bad && sva_exp != out.rpt) begin
          $error("ri_acc_errq: report out of order or altered");
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  a_cnt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_r <= CNT_W'(DEPTH))
  else $error("ri_acc_errq: count beyond the depth");
  // No report is dropped: the hold keeps room for every report in flight.
  a_no_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !drop)
  else $error("ri_acc_errq: report dropped (count %0d)", cnt_r);
  a_drop_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> (cnt_r == CNT_W'(DEPTH)))
  else $error("ri_acc_errq: report dropped with room in the queue");
  a_upd_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_v |-> (!h_v || keep[0]))
  else $error("ri_acc_errq: update-path report dropped");
  c_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_v && i_drn_v);
  c_sum :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sum_v);
  c_three :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) h_v && i_upd_v && i_drn_v);
  c_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop);
  c_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hold_r);
  c_full_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hold_r && (cnt_r > CNT_W'(HOLD_THR + 4)));
  c_parity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) h_bad);
`endif

endmodule
