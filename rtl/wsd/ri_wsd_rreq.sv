// ri_wsd_rreq: registered scratchpad read request of the weight stream decoder. The
// request to the scratchpad (o_valid, o_addr) comes straight from the output register,
// and a second register (skid) takes the request offered in a cycle the scratchpad
// refuses the held one, so the upstream side never sees the scratchpad's ready:
// o_in_ready is the skid register's empty flag. i_ready only enables the two registers
// (output <= skid or upstream request, skid cleared). A held request stays offered,
// unchanged, until accepted (no flush: every request taken is issued, so the owners of
// the outstanding reads can count it as outstanding from the cycle it is taken).
// Handshakes: valid/ready on both sides. Latency: one cycle; one request per cycle
// while the scratchpad accepts every cycle.
module ri_wsd_rreq #(
    parameter int unsigned WA = 16  // word address bits
) (
    input  logic          i_clk,       // clock
    input  logic          i_rst_n,     // synchronous reset, active low
    // upstream request
    input  logic          i_in_valid,  // request offered
    output logic          o_in_ready,  // request taken (registered: skid empty)
    input  logic [WA-1:0] i_in_addr,   // word address
    // scratchpad port
    output logic          o_valid,     // request (registered)
    input  logic          i_ready,     // request accepted
    output logic [WA-1:0] o_addr,      // word address (registered)
    // status
    output logic          o_busy       // a request is held
);

  logic          out_vld_r;
  logic [WA-1:0] out_addr_r;
  logic          skid_vld_r;
  logic [WA-1:0] skid_addr_r;
  logic          in_fire;
  logic          out_free;  // the output register is empty or leaves this cycle

  assign o_in_ready = !skid_vld_r;
  assign in_fire    = i_in_valid && !skid_vld_r;
  assign out_free   = !out_vld_r || i_ready;

  // ------------------------------------------------------------ valid flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_vld_r  <= 1'b0;
      skid_vld_r <= 1'b0;
    end else begin
      if (out_free) begin
        out_vld_r <= skid_vld_r || in_fire;
      end
      if (out_free) begin
        skid_vld_r <= 1'b0;
      end else if (in_fire) begin
        skid_vld_r <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------ addresses
  // The skid register only fills while the output register holds a refused request;
  // the output register takes the skid first, so requests leave in order.
  always_ff @(posedge i_clk) begin
    if (out_free && (skid_vld_r || in_fire)) begin
      out_addr_r <= skid_vld_r ? skid_addr_r : i_in_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!out_free && in_fire) begin
      skid_addr_r <= i_in_addr;
    end
  end

  assign o_valid = out_vld_r;
  assign o_addr  = out_addr_r;
  assign o_busy  = out_vld_r || skid_vld_r;

`ifndef SYNTHESIS
  a_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(
      o_addr
  )))
  else $error("ri_wsd_rreq: request withdrawn or changed before acceptance");
  a_skid_only_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_vld_r |-> out_vld_r)
  else $error("ri_wsd_rreq: skid register full with the output register empty");
`endif

endmodule
