// ri_bsch_dly: delay line of DEPTH register stages that keeps side information beside
// the datapath (the reference's M-dly and A-dly stages, chapter 7.10.5 of "Acceleration
// of Engineering & Scientific Applications using Trivial Operand Processing"). The valid
// bit of every stage is reset and cleared by i_flush; a data stage loads only when the
// stage before it holds a valid entry. Latency: DEPTH cycles, no handshake (the
// pipeline downstream of the issue stage never stalls).
module ri_bsch_dly #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 1
) (
    input  logic             i_clk,    // clock
    input  logic             i_rst_n,  // synchronous reset, active low
    input  logic             i_flush,  // drop every entry
    input  logic             i_valid,  // entry enters
    input  logic [WIDTH-1:0] i_data,   // its data
    output logic             o_valid,  // entry leaves, DEPTH cycles later
    output logic [WIDTH-1:0] o_data,   // its data
    output logic             o_busy    // an entry is in the line
);

  logic [DEPTH-1:0]            vld_r;
  logic [DEPTH-1:0][WIDTH-1:0] dat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      vld_r <= '0;
    end else begin
      vld_r[0] <= i_valid;
      for (int d = 1; d < DEPTH; d++) begin
        vld_r[d] <= vld_r[d-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      dat_r[0] <= i_data;
    end
    for (int d = 1; d < DEPTH; d++) begin
      if (vld_r[d-1]) begin
        dat_r[d] <= dat_r[d-1];
      end
    end
  end

  assign o_valid = vld_r[DEPTH-1];
  assign o_data  = dat_r[DEPTH-1];
  assign o_busy  = (vld_r != '0);

  // ------------------------------------------------------------ parameter checks
  if (DEPTH < 1) begin : g_depth_check
    $error("ri_bsch_dly: DEPTH must be at least 1");
  end

`ifndef SYNTHESIS
  a_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_valid |-> ##DEPTH (o_valid && o_data == $past(
      i_data, DEPTH
  )))
  else $error("ri_bsch_dly: entry lost or changed in the delay line");
`endif

endmodule
