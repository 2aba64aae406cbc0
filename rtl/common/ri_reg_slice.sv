// ri_reg_slice: valid/ready register slice with registered valid and data and full
// throughput: a new word is taken in the cycle the held one leaves
// (o_ready = !o_valid || i_ready, so the ready path is combinational from i_ready).
// Handshakes: valid/ready on both sides. Latency: one cycle.
module ri_reg_slice #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             i_clk,    // clock
    input  logic             i_rst_n,  // synchronous reset, active low
    // upstream
    input  logic             i_valid,  // word offered
    output logic             o_ready,  // slice takes the word
    input  logic [WIDTH-1:0] i_data,   // word
    // downstream
    output logic             o_valid,  // registered word available
    input  logic             i_ready,  // downstream takes the word
    output logic [WIDTH-1:0] o_data    // registered word
);

  logic             valid_r;
  logic             valid_nxt;
  logic [WIDTH-1:0] data_r;
  logic             load;

  assign o_ready = !valid_r || i_ready;
  assign load    = i_valid && o_ready;

  always_comb begin
    valid_nxt = valid_r;
    if (o_ready) begin
      valid_nxt = i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      data_r <= i_data;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;

  // ------------------------------------------------------------ parameter checks
  if (WIDTH < 1) begin : g_width_check
    $error("ri_reg_slice: WIDTH must be at least 1");
  end

`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("ri_reg_slice: output word dropped or changed");
  a_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && o_ready |=> o_valid && o_data == $past(
      i_data
  ))
  else $error("ri_reg_slice: accepted word lost");
`endif

endmodule
