// ri_vpp_rdarb: the post-processor's scratchpad read port, shared by the parameter reader
// (records and the PWL table) and the residual reader (or the pooling reader). The port
// request (o_rd_valid, o_rd_addr) is a register: it takes a requester's read when it is
// empty or its read is accepted in that cycle (i_rd_ready), and holds it until accepted.
// When both requesters offer a read the grant alternates. A requester's ready is that
// load enable with its grant, so i_rd_ready only enables register updates. Each read
// carries its requester's tag; o_prm_acc / o_res_acc with o_acc_tag mark the cycle the
// port accepts a read, from which the requester tracks its response (SPM_RD_LAT cycles
// later, in order). i_flush withdraws a read not yet accepted (the requesters drop their
// own in that cycle). Latency: one cycle from hand-off to the port.
module ri_vpp_rdarb
  import ri_cfg_pkg::*;
#(
    parameter  cfg_t        CFG   = CFG_VISION,
    parameter  int unsigned TAG_W = 1,
    localparam int unsigned WA    = spm_waddr_w(CFG)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,      // withdraw a read not yet accepted
    // requester 0: parameter reader
    input  logic             i_prm_valid,
    output logic             o_prm_ready,  // read handed to the port register
    input  logic [   WA-1:0] i_prm_addr,
    input  logic [TAG_W-1:0] i_prm_tag,
    // requester 1: residual or pooling reader
    input  logic             i_res_valid,
    output logic             o_res_ready,
    input  logic [   WA-1:0] i_res_addr,
    input  logic [TAG_W-1:0] i_res_tag,
    // scratchpad read port
    output logic             o_rd_valid,
    input  logic             i_rd_ready,
    output logic [   WA-1:0] o_rd_addr,
    // accepted reads
    output logic             o_prm_acc,    // the port accepted a read of requester 0
    output logic             o_res_acc,    // ... of requester 1
    output logic [TAG_W-1:0] o_acc_tag,    // its tag
    output logic             o_busy        // a read waits in the port register
);

  logic             v_r;  // the port register holds a read
  logic             own_r;  // its requester (1: requester 1)
  logic [   WA-1:0] addr_r;
  logic [TAG_W-1:0] tag_r;
  logic             last_res_r;  // the last read loaded was requester 1's
  logic             load;  // the port register takes a read this cycle, if one is offered
  logic             sel_res;  // requester 1 has the grant

  assign load        = !v_r || i_rd_ready;
  assign sel_res     = (i_prm_valid && i_res_valid) ? !last_res_r : i_res_valid;

  assign o_prm_ready = load && !sel_res;
  assign o_res_ready = load && sel_res;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_r        <= 1'b0;
      last_res_r <= 1'b0;
    end else if (i_flush) begin
      v_r <= 1'b0;
    end else if (load) begin
      v_r <= i_prm_valid || i_res_valid;
      if (i_prm_valid || i_res_valid) begin
        last_res_r <= sel_res;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load && (i_prm_valid || i_res_valid)) begin
      own_r  <= sel_res;
      addr_r <= sel_res ? i_res_addr : i_prm_addr;
      tag_r  <= sel_res ? i_res_tag : i_prm_tag;
    end
  end

  assign o_rd_valid = v_r;
  assign o_rd_addr  = addr_r;
  assign o_prm_acc  = v_r && i_rd_ready && !own_r;
  assign o_res_acc  = v_r && i_rd_ready && own_r;
  assign o_acc_tag  = tag_r;
  assign o_busy     = v_r;

`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
      o_rd_addr
  )))
  else $error("ri_vpp_rdarb: port request changed before it was accepted");
  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_prm_ready && o_res_ready))
  else $error("ri_vpp_rdarb: both requesters handed a read in one cycle");
`endif

endmodule
