// ri_req_reg: request output register of a requester port (the scratchpad's requesters
// drive valid and request from it), with a next-request register behind it. o_valid and o_data are the output register itself
// (no logic to the port). o_ready, the producer's ready, is a register (the next-request
// register is empty), so i_ready reaches only the load enables of the two registers and
// the select of what the output register loads: the next-request register when it holds
// a request, else the producer's new one.
// Timing: a request taken while the output register is empty or being accepted is
// offered the next cycle (as through a register slice); one taken while the output waits
// is parked in the next-request register and offered in the cycle after the waiting one
// is accepted, so one request per cycle passes through backpressure with no gap.
// i_drop empties the next-request register (the output register's request stays until
// accepted). Handshakes: valid/ready on both sides.
module ri_req_reg #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_drop,   // discard the parked request
    // producer
    input  logic             i_valid,
    output logic             o_ready,  // the next-request register is empty (register)
    input  logic [WIDTH-1:0] i_data,
    // requester port
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,
    // status
    output logic             o_busy    // a request is held in either register
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             nxt_valid_r;
  logic [WIDTH-1:0] nxt_data_r;
  logic             take;  // the producer's request is accepted
  logic             out_load;  // the output register is empty or being accepted
  logic             park;  // the accepted request waits in the next-request register
  logic             out_valid_nxt;
  logic             nxt_valid_nxt;

  assign o_ready  = !nxt_valid_r;
  assign take     = i_valid && !nxt_valid_r;
  assign out_load = !out_valid_r || i_ready;
  assign park     = take && !out_load;

  always_comb begin
    out_valid_nxt = out_valid_r;
    if (out_load) begin
      out_valid_nxt = (nxt_valid_r && !i_drop) || take;
    end
  end

  always_comb begin
    nxt_valid_nxt = nxt_valid_r;
    if (nxt_valid_r && out_load) begin
      nxt_valid_nxt = 1'b0;
    end else if (park) begin
      nxt_valid_nxt = 1'b1;
    end
    if (i_drop) begin
      nxt_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      nxt_valid_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
      nxt_valid_r <= nxt_valid_nxt;
    end
  end

  // Datapath registers: the ready only enables the output register and selects its source.
  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_data_r <= nxt_valid_r ? nxt_data_r : i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (park) begin
      nxt_data_r <= i_data;
    end
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;
  assign o_busy  = out_valid_r || nxt_valid_r;

  if (WIDTH < 1) begin : g_width_check
    $error("ri_req_reg: WIDTH must be at least 1");
  end

`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nxt_valid_r && i_ready && !i_drop |=> o_valid && o_data == $past(
      nxt_data_r
  ));
  a_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && out_load && !nxt_valid_r |=> o_valid && o_data == $past(
      i_data
  ));
  a_park_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nxt_valid_r |-> out_valid_r);
`endif

endmodule
