// ri_spm_arb: scratchpad bank arbiter over the SPM_REQS requesters of one bank.
// Requesters that are not promoted are served in the fixed priority order WVAL0, WVAL1,
// WMETA, WIN, VPP_RD, VPP_WR, DMA_WR, DMA_RD, SCRUB (compute streams first). A promoted
// requester (waited for the starvation limit) wins over every requester that is not
// promoted; promoted requesters share the bank round-robin, so each is passed by every
// other requester at most once. i_wb_force (write-back queue full) takes the cycle from
// requesters that are not promoted, never from promoted ones.
// i_req must already be masked by bank availability.
// Latency: grant combinational from the requests; round-robin pointer updates one cycle
// after a promoted grant. No handshake of its own: the grant is the requester's ready.
module ri_spm_arb
  import ri_pkg::*;
#(
    localparam int unsigned N     = SPM_REQS,
    localparam int unsigned IDX_W = $clog2(N)
) (
    input  logic             i_clk,       // clock
    input  logic             i_rst_n,     // synchronous reset, active low
    // requests of this bank
    input  logic [    N-1:0] i_req,       // eligible requests (bank available)
    input  logic [    N-1:0] i_promoted,  // requester waited for the starvation limit
    input  logic             i_wb_force,  // write-back queue full: take the cycle
    // grant
    output logic [    N-1:0] o_grant,     // one-hot grant, zero when no requester wins
    output logic [IDX_W-1:0] o_grant_idx  // index of the granted requester
);

  // Fixed priority order, highest first.
  localparam int unsigned PRIO[N] = '{
      SPM_P_WVAL0,
      SPM_P_WVAL1,
      SPM_P_WMETA,
      SPM_P_WIN,
      SPM_P_VPP_RD,
      SPM_P_VPP_WR,
      SPM_P_DMA_WR,
      SPM_P_DMA_RD,
      SPM_P_SCRUB
  };

  logic [    N-1:0] req_prom;
  logic             any_prom;
  logic [    N-1:0] rr_grant;
  logic [IDX_W-1:0] rr_grant_idx;
  logic [    N-1:0] fixed_grant;

  assign req_prom = i_req & i_promoted;
  assign any_prom = (req_prom != '0);

  // ------------------------------------------------------------ promoted requesters
  ri_rr_arb #(
      .N(N)
  ) u_rr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req_prom),
      .i_advance  (any_prom),
      .o_grant    (rr_grant),
      .o_grant_idx(rr_grant_idx)
  );

  // ------------------------------------------------------------ fixed priority
  always_comb begin
    fixed_grant = '0;
    for (int k = N - 1; k >= 0; k--) begin
      if (i_req[PRIO[k]]) begin
        fixed_grant          = '0;
        fixed_grant[PRIO[k]] = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------ final selection
  always_comb begin
    if (any_prom) begin
      o_grant = rr_grant;
    end else if (i_wb_force) begin
      o_grant = '0;
    end else begin
      o_grant = fixed_grant;
    end
  end

  always_comb begin
    o_grant_idx = '0;
    for (int unsigned k = 0; k < N; k++) begin
      if (o_grant[k]) begin
        o_grant_idx = o_grant_idx | IDX_W'(k);
      end
    end
  end

  // ------------------------------------------------------------ parameter checks
  if (N != 9 || SPM_P_SCRUB != N - 1) begin : g_n_check
    $error("ri_spm_arb: the priority table expects 8 ports and the scrubber last");
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("ri_spm_arb: more than one grant");
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("ri_spm_arb: grant without request");
  a_prom_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_prom |-> (o_grant & req_prom) != '0)
  else $error("ri_spm_arb: promoted requester passed over");
  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_req != '0) && !i_wb_force |-> o_grant != '0)
  else $error("ri_spm_arb: requests without grant");
  a_rr_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_prom |-> rr_grant_idx == o_grant_idx)
  else $error("ri_spm_arb: round-robin index disagrees with grant");
  a_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant != '0) |-> o_grant[o_grant_idx])
  else $error("ri_spm_arb: grant index disagrees with grant");
`endif

endmodule
