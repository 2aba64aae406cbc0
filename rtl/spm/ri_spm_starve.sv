// ri_spm_starve: starvation counters of the scratchpad requesters, one per requester
// (a requester addresses one bank at a time, so one counter serves every bank arbiter).
// A counter holds the consecutive cycles its requester has waited (request valid and not
// granted); it clears on a grant or when the request is withdrawn and saturates at its
// maximum. A requester is promoted while its count is at least i_limit, i.e. from the
// i_limit-th consecutive waiting cycle on; i_limit = 0 promotes every request at once
// (pure round-robin).
// Latency: o_promoted is a compare on registered counts (no path from the grant).
module ri_spm_starve #(
    parameter int unsigned N     = 9,
    parameter int unsigned CNT_W = 8
) (
    input  logic             i_clk,      // clock
    input  logic             i_rst_n,    // synchronous reset, active low
    // requester handshakes
    input  logic [    N-1:0] i_valid,    // request valid (any bank)
    input  logic [    N-1:0] i_ready,    // request granted
    // control
    input  logic [CNT_W-1:0] i_limit,    // waiting cycles before promotion
    // promotion
    output logic [    N-1:0] o_promoted  // requester is promoted
);

  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  logic [N-1:0][CNT_W-1:0] wait_cnt_r;
  logic [N-1:0][CNT_W-1:0] wait_cnt_nxt;

  always_comb begin
    for (int unsigned k = 0; k < N; k++) begin
      if (!i_valid[k] || i_ready[k]) begin
        wait_cnt_nxt[k] = '0;
      end else if (wait_cnt_r[k] != CNT_MAX) begin
        wait_cnt_nxt[k] = wait_cnt_r[k] + 1'b1;
      end else begin
        wait_cnt_nxt[k] = wait_cnt_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_cnt_r <= '0;
    end else begin
      wait_cnt_r <= wait_cnt_nxt;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < N; k++) begin
      o_promoted[k] = i_valid[k] && (wait_cnt_r[k] >= i_limit);
    end
  end

  // ------------------------------------------------------------ parameter checks
  if (N < 1 || CNT_W < 1) begin : g_param_check
    $error("ri_spm_starve: N and CNT_W must be at least 1");
  end

`ifndef SYNTHESIS
  for (genvar k = 0; k < N; k++) begin : g_sva
    a_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_valid[k] || i_ready[k]) |=> wait_cnt_r[k] == '0)
    else $error("ri_spm_starve: counter %0d not cleared", k);
    a_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[k] && !i_ready[k] && wait_cnt_r[k] != CNT_MAX
      |=> wait_cnt_r[k] == $past(
        wait_cnt_r[k]
    ) + 1'b1)
    else $error("ri_spm_starve: counter %0d did not count", k);
    a_ready_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ready[k] |-> i_valid[k])
    else $error("ri_spm_starve: grant %0d without request", k);
  end
`endif

endmodule
