// ri_cp_err: the command processor's own error reports and the client response waits.
// Reports: the execution sequencer raises up to OWN_N report kinds in one cycle (each a
// one-cycle pulse, at most one per kind) plus a fatal report. o_err carries one report
// per cycle: the fatal report first, then the pending reports, then new ones, each by
// kind (lowest first: rejected descriptor, record write error, software abort, job FIFO
// parity). A kind that is not sent waits in its pending register. A new report of a kind
// whose pending register still waits is merged into it; by the kinds' rates that happens
// only for the fixed-content kinds (software abort, FIFO parity), whose reports are
// identical. A pending register keeps only what varies in its kind: the whole report of a
// rejected descriptor, the address of a record write error, the valid bit of the others.
// Client waits: a TIMEOUT of the descriptor-fetch or the completion-record ID that finds
// that ID with a response outstanding starts a wait; the next response of the ID (last R
// beat, B) or the ID going idle ends it. A wait longer than a non-zero drain limit means
// the bus is hung: o_client_hung rises and stays high until reset.
// Latency: a report sent without waiting leaves on o_err the cycle after its pulse;
// o_client_hung is registered, one cycle after the wait reaches the limit.
module ri_cp_err
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter int unsigned OWN_N = 4
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // reports of the execution sequencer
    input  err_evt_t             i_fatal_evt,    // fatal report, taken at once
    input  err_evt_t [OWN_N-1:0] i_own_evt,      // one per kind, lowest first
    output err_evt_t             o_err,
    // client response waits
    input  logic     [     31:0] i_drain_limit,  // 0 = off
    input  logic                 i_fetch_to,     // TIMEOUT report of the fetch ID
    input  logic                 i_fetch_busy,   // a fetch is outstanding
    input  logic                 i_fetch_done,   // last beat of a fetch taken
    input  logic                 i_rec_to,       // TIMEOUT report of the record ID
    input  logic                 i_rec_issue,    // record AW accepted
    input  logic                 i_rec_done,     // record B accepted
    output logic                 o_client_hung
);

  localparam int unsigned OWN_REJ = 0;  // rejected descriptor: class, detail, address
  localparam int unsigned OWN_WR = 1;  // record write error: address only
  localparam int unsigned OWN_SW = 2;  // kinds whose reports are identical
  localparam int unsigned OWN_FIFO = 3;
  // Longest wait of a pending report. A rejected descriptor comes at most every second
  // cycle and a record write error at most every third (one record in flight, AW to B),
  // so a pending rejection waits only for a fatal report and a pending write error for
  // one rejection more; the two leave at least one cycle in six free. A software abort
  // comes from a register write (at least eight cycles apart) and FIFO parity errors
  // only until the abort's flush, so the last two kinds wait a few such windows.
  localparam int unsigned WAIT_REJ = 1;
  localparam int unsigned WAIT_WR = 2;
  localparam int unsigned WAIT_LOW = 24;

  // ------------------------------------------------------------ report queue
  err_evt_t              rej_pend_r;  // pending report of a rejected descriptor
  logic     [ OWN_N-1:0] pend_v_r;  // kinds with a pending report
  logic     [ OWN_N-1:0] pend_v_nxt;
  logic     [AXI_AW-1:0] wr_addr_r;  // address of the pending record write error
  err_evt_t [ OWN_N-1:0] pend;  // pending reports, fixed fields restored (combinational)
  err_evt_t [ OWN_N-1:0] pend_nxt;
  err_evt_t              err_r;
  err_evt_t              err_nxt;
  logic     [ OWN_N-1:0] pend_v;
  logic     [ OWN_N-1:0] new_v;
  logic     [ OWN_N-1:0] take_pend;  // pending register sent this cycle
  logic     [ OWN_N-1:0] take_new;  // new report sent without waiting
  logic     [ OWN_N-1:0] merge;

  // The fixed fields of a kind are those the execution sequencer gives it (ri_cp_rec).
  always_comb begin
    pend                 = '0;
    pend[OWN_REJ]        = rej_pend_r;
    pend[OWN_WR].valid   = pend_v_r[OWN_WR];
    pend[OWN_WR].src     = SRC_CP;
    pend[OWN_WR].cls     = ERR_WR_BUS;
    pend[OWN_WR].addr    = wr_addr_r;
    pend[OWN_SW].valid   = pend_v_r[OWN_SW];
    pend[OWN_SW].src     = SRC_CP;
    pend[OWN_SW].cls     = ERR_SW_ABORT;
    pend[OWN_FIFO].valid = pend_v_r[OWN_FIFO];
    pend[OWN_FIFO].src   = SRC_CP;
    pend[OWN_FIFO].cls   = ERR_FIFO_CTRL;
    for (int s = 0; s < OWN_N; s++) begin
      if (!pend_v_r[s]) begin
        pend[s] = '0;
      end
      pend_v[s] = pend_v_r[s];
      new_v[s]  = i_own_evt[s].valid;
    end
  end

  // Fixed priority by kind: the rejected descriptor and the record write error, which
  // carry an address, are never kept waiting behind the fixed-content kinds.
  always_comb begin
    take_pend = '0;
    take_new  = '0;
    err_nxt   = '0;
    if (i_fatal_evt.valid) begin
      err_nxt = i_fatal_evt;
    end else if (pend_v != '0) begin
      take_pend = pend_v & (~pend_v + 1'b1);  // lowest pending kind
      for (int s = 0; s < OWN_N; s++) begin
        if (take_pend[s]) begin
          err_nxt = pend[s];
        end
      end
    end else begin
      take_new = new_v & (~new_v + 1'b1);  // lowest new kind
      for (int s = 0; s < OWN_N; s++) begin
        if (take_new[s]) begin
          err_nxt = i_own_evt[s];
        end
      end
    end
  end

  // A served register takes the kind's new report; a waiting one keeps its report.
  always_comb begin
    for (int s = 0; s < OWN_N; s++) begin
      merge[s]    = pend_v[s] && !take_pend[s] && new_v[s];
      pend_nxt[s] = pend[s];
      if (!pend_v[s] || take_pend[s]) begin
        pend_nxt[s] = (new_v[s] && !take_new[s]) ? i_own_evt[s] : '0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < OWN_N; s++) begin
      pend_v_nxt[s] = pend_nxt[s].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rej_pend_r <= '0;
      pend_v_r   <= '0;
      wr_addr_r  <= '0;
      err_r      <= '0;
    end else begin
      rej_pend_r <= pend_nxt[OWN_REJ];
      pend_v_r   <= pend_v_nxt;
      wr_addr_r  <= pend_nxt[OWN_WR].addr;
      err_r      <= err_nxt;
    end
  end

  assign o_err = err_r;

  // ------------------------------------------------------------ client response waits
  logic        fetch_wait_r;
  logic        fetch_wait_nxt;
  logic [31:0] fetch_cnt_r;
  logic [31:0] fetch_cnt_nxt;
  logic        rec_out_r;  // a record write has its AW accepted and no B yet
  logic        rec_out_nxt;
  logic        rec_wait_r;
  logic        rec_wait_nxt;
  logic [31:0] rec_cnt_r;
  logic [31:0] rec_cnt_nxt;
  logic        hung_r;
  logic        hung_nxt;

  // A response in the cycle the TIMEOUT report arrives ends the wait before it starts.
  always_comb begin
    fetch_wait_nxt = (fetch_wait_r || i_fetch_to) && i_fetch_busy && !i_fetch_done;
    rec_out_nxt    = (rec_out_r || i_rec_issue) && !i_rec_done;
    rec_wait_nxt   = (rec_wait_r || i_rec_to) && rec_out_r && !i_rec_done;
  end

  // Wait counters, saturating; the limit is compared like the abort drain's.
  always_comb begin
    fetch_cnt_nxt = '0;
    rec_cnt_nxt   = '0;
    if (fetch_wait_r) begin
      fetch_cnt_nxt = (fetch_cnt_r == '1) ? fetch_cnt_r : fetch_cnt_r + 32'd1;
    end
    if (rec_wait_r) begin
      rec_cnt_nxt = (rec_cnt_r == '1) ? rec_cnt_r : rec_cnt_r + 32'd1;
    end
    hung_nxt = hung_r || ((i_drain_limit != '0) &&
                          ((fetch_wait_r && (fetch_cnt_r >= i_drain_limit)) ||
                           (rec_wait_r && (rec_cnt_r >= i_drain_limit))));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_wait_r <= 1'b0;
      fetch_cnt_r  <= '0;
      rec_out_r    <= 1'b0;
      rec_wait_r   <= 1'b0;
      rec_cnt_r    <= '0;
      hung_r       <= 1'b0;
    end else begin
      fetch_wait_r <= fetch_wait_nxt;
      fetch_cnt_r  <= fetch_cnt_nxt;
      rec_out_r    <= rec_out_nxt;
      rec_wait_r   <= rec_wait_nxt;
      rec_cnt_r    <= rec_cnt_nxt;
      hung_r       <= hung_nxt;
    end
  end

  assign o_client_hung = hung_r;

  // ------------------------------------------------------------ elaboration checks
  if (OWN_N != 4) begin : g_bad_kinds
    $error("ri_cp_err: built for four report kinds (descriptor, record write, abort, FIFO)");
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  for (genvar s = 0; s < OWN_N; s++) begin : g_kind_sva
    localparam int unsigned WAIT = (s == 0) ? WAIT_REJ : (s == 1) ? WAIT_WR : WAIT_LOW;
    a_pend_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_v[s] |-> ##[0:WAIT] take_pend[s])
    else $error("ri_cp_err: pending report of kind %0d waited too long", s);
    // Descriptor and record-write reports carry an address: they are never merged.
    if (s != OWN_SW && s != OWN_FIFO) begin : g_no_merge
      a_no_merge :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !merge[s])
      else $error("ri_cp_err: report of kind %0d arrived while its pending one waited", s);
    end else begin : g_merge_same
      a_merge_same :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) merge[s] |-> i_own_evt[s] == pend[s])
      else $error("ri_cp_err: merged report of kind %0d differs from the pending one", s);
    end
  end
  // The kinds kept by their valid bit (and address) carry the fixed fields restored above.
  a_fixed_wr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_own_evt[OWN_WR].valid |-> i_own_evt[OWN_WR].src == SRC_CP &&
      i_own_evt[OWN_WR].cls == ERR_WR_BUS && i_own_evt[OWN_WR].info == '0)
  else $error("ri_cp_err: record write report with unexpected fields");
  a_fixed_sw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_own_evt[OWN_SW].valid |-> i_own_evt[OWN_SW].src == SRC_CP &&
      i_own_evt[OWN_SW].cls == ERR_SW_ABORT && i_own_evt[OWN_SW].info == '0 &&
      i_own_evt[OWN_SW].addr == '0)
  else $error("ri_cp_err: software abort report with unexpected fields");
  a_fixed_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_own_evt[OWN_FIFO].valid |-> i_own_evt[OWN_FIFO].src == SRC_CP &&
      i_own_evt[OWN_FIFO].cls == ERR_FIFO_CTRL && i_own_evt[OWN_FIFO].info == '0 &&
      i_own_evt[OWN_FIFO].addr == '0)
  else $error("ri_cp_err: job FIFO report with unexpected fields");
  a_err_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid |-> o_err.src == SRC_CP)
  else $error("ri_cp_err: own report without the command processor as its source");
  a_fatal_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fatal_evt.valid |=> !i_fatal_evt.valid)
  else $error("ri_cp_err: fatal report on two consecutive cycles");
  a_take_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take_pend | take_new))
  else $error("ri_cp_err: two reports sent in one cycle");
  a_rec_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_issue |-> !rec_out_r)
  else $error("ri_cp_err: second record write issued before the first B response");
  a_hung_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hung_r |=> hung_r)
  else $error("ri_cp_err: client hang indication dropped");
  c_merge_sw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) merge[OWN_SW]);
  c_wait_fetch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fetch_wait_r);
  c_wait_rec :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rec_wait_r);
`endif

endmodule
