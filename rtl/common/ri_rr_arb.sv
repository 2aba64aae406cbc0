// ri_rr_arb: round-robin arbiter over N requesters. o_grant is the first requester at
// or after the priority pointer, searching upward and wrapping; it is combinational
// from i_req and the pointer and is one-hot whenever any request is present. When
// i_advance is high the pointer moves to the requester after the granted one, so a
// requester that is granted and advanced waits behind every other active requester.
// With i_advance low the grant holds while its request does (locked transfers).
// Latency: grant combinational; pointer update one cycle.
module ri_rr_arb #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,       // clock
    input  logic             i_rst_n,     // synchronous reset, active low
    input  logic [    N-1:0] i_req,       // requests
    input  logic             i_advance,   // grant used: rotate priority past it
    output logic [    N-1:0] o_grant,     // one-hot grant, zero without requests
    output logic [IDX_W-1:0] o_grant_idx  // index of the granted requester
);

  logic [N-1:0] prio_r;  // one-hot: requester with the highest priority
  logic [N-1:0] prio_nxt;
  logic [N-1:0] mask_hi;  // requesters at or above the pointer
  logic [N-1:0] req_hi;
  logic [N-1:0] grant_hi;
  logic [N-1:0] grant_all;

  // Thermometer mask of the one-hot pointer: its bit and every bit above it.
  assign mask_hi   = ~(prio_r - 1'b1);

  assign req_hi    = i_req & mask_hi;

  // Lowest set bit of each request vector.
  assign grant_hi  = req_hi & (~req_hi + 1'b1);
  assign grant_all = i_req & (~i_req + 1'b1);
  assign o_grant   = (req_hi != '0) ? grant_hi : grant_all;

  always_comb begin
    o_grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (o_grant[i]) begin
        o_grant_idx = o_grant_idx | IDX_W'(i);
      end
    end
  end

  // Pointer: the requester after the granted one, wrapping.
  if (N > 1) begin : g_rotate
    always_comb begin
      prio_nxt = prio_r;
      if (i_advance && (i_req != '0)) begin
        prio_nxt = {o_grant[N-2:0], o_grant[N-1]};
      end
    end
  end else begin : g_single
    // One requester: nothing to rotate (the name marks the input as unused on purpose).
    logic unused_advance;
    assign unused_advance = i_advance;
    assign prio_nxt       = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= N'(1);
    end else begin
      prio_r <= prio_nxt;
    end
  end

  // ------------------------------------------------------------ parameter checks
  if (N < 1) begin : g_n_check
    $error("ri_rr_arb: N must be at least 1");
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("ri_rr_arb: grant not one-hot");
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("ri_rr_arb: grant without request");
  a_grant_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_grant != '0))
  else $error("ri_rr_arb: requests without grant");
  a_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant != '0) |-> o_grant[o_grant_idx])
  else $error("ri_rr_arb: grant index disagrees with grant");
  a_prio_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(prio_r))
  else $error("ri_rr_arb: priority pointer not one-hot");
`endif

endmodule
