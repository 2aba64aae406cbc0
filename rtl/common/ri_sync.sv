// ri_sync: multi-flop synchronizer for level signals entering the i_clk domain.
// Each bit is synchronized on its own, so a multi-bit i_d must be a Gray code or
// otherwise change one bit at a time (or be qualified by a synchronized handshake).
// Latency: STAGES i_clk cycles. Resets to zero. Technology mapping point for a
// synchronizer cell; the behavioural model is a flop chain.
module ri_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             i_clk,    // destination clock
    input  logic             i_rst_n,  // destination synchronous reset, active low
    input  logic [WIDTH-1:0] i_d,      // asynchronous input
    output logic [WIDTH-1:0] o_q       // synchronized output
);

  logic [STAGES-1:0][WIDTH-1:0] sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r <= '0;
    end else begin
      sync_r[0] <= i_d;
      for (int unsigned s = 1; s < STAGES; s++) begin
        sync_r[s] <= sync_r[s-1];
      end
    end
  end

  assign o_q = sync_r[STAGES-1];

  // ------------------------------------------------------------ parameter checks
  if (WIDTH < 1) begin : g_width_check
    $error("ri_sync: WIDTH must be at least 1");
  end
  if (STAGES < 2) begin : g_stages_check
    $error("ri_sync: STAGES must be at least 2");
  end

`ifndef SYNTHESIS
  // The output only ever takes a value the input held STAGES cycles earlier.
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##STAGES !$isunknown(
      $past(i_d, STAGES)
  ) |-> (o_q == $past(
      i_d, STAGES
  )))
  else $error("ri_sync: output does not follow the input");
`endif

endmodule
