// ri_vpp_rdarb: the post-processor's scratchpad read port, shared by the parameter reader
// (records and the PWL table) and the residual reader. Each requester offers a read
// (valid, word address) held until accepted; when both offer, the grant alternates, and a
// grant is held while its read waits for i_rd_ready, so the port request stays stable.
// i_flush drops the hold (the requesters withdraw their reads in that cycle).
// The grant depends on registers and the requesters' offers only, never on i_rd_ready.
// Responses are not routed here: each requester tracks its own accepted reads, which
// respond exactly SPM_RD_LAT cycles later, in order. Latency: none (a multiplexer).
module ri_vpp_rdarb
  import ri_cfg_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_VISION,
    localparam int unsigned WA  = spm_waddr_w(CFG)
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_flush,      // requesters withdraw their reads
    // requester 0: parameter reader
    input  logic          i_prm_valid,
    output logic          o_prm_ready,
    input  logic [WA-1:0] i_prm_addr,
    // requester 1: residual reader
    input  logic          i_res_valid,
    output logic          o_res_ready,
    input  logic [WA-1:0] i_res_addr,
    // scratchpad read port
    output logic          o_rd_valid,
    input  logic          i_rd_ready,
    output logic [WA-1:0] o_rd_addr
);

  logic last_res_r;  // the last accepted read was the residual reader's
  logic hold_r;  // a read was offered and not accepted in the previous cycle
  logic hold_res_r;  // owner of that read
  logic sel_res;  // residual reader owns the port this cycle

  always_comb begin
    if (hold_r) begin
      sel_res = hold_res_r;
    end else if (i_prm_valid && i_res_valid) begin
      sel_res = !last_res_r;
    end else begin
      sel_res = i_res_valid;
    end
  end

  assign o_rd_valid  = sel_res ? i_res_valid : i_prm_valid;
  assign o_rd_addr   = sel_res ? i_res_addr : i_prm_addr;
  assign o_prm_ready = !sel_res && i_rd_ready;
  assign o_res_ready = sel_res && i_rd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_res_r <= 1'b0;
      hold_r     <= 1'b0;
      hold_res_r <= 1'b0;
    end else if (i_flush) begin
      hold_r <= 1'b0;
    end else begin
      hold_r     <= o_rd_valid && !i_rd_ready;
      hold_res_r <= sel_res;
      if (o_rd_valid && i_rd_ready) begin
        last_res_r <= sel_res;
      end
    end
  end

`ifndef SYNTHESIS
  a_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_r |-> (hold_res_r ? i_res_valid : i_prm_valid))
  else $error("ri_vpp_rdarb: a read was withdrawn before it was accepted");
  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_prm_ready && o_res_ready))
  else $error("ri_vpp_rdarb: both requesters accepted in one cycle");
`endif

endmodule
