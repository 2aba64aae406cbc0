// ri_reset_sync: reset synchronizer, asynchronous assertion, synchronous deassertion.
// o_rst_n falls as soon as i_rst_n falls (no clock needed) and rises STAGES i_clk edges
// after i_rst_n rises, so the reset it drives is released on a clock edge of i_clk.
// This is the one cell with an asynchronous reset: its flops must catch a reset pulse
// that no clock edge sees. i_test_en bypasses the synchronizer so scan controls reset.
// Latency: assertion immediate, deassertion STAGES cycles. Technology mapping point
// for a reset synchronizer cell.
module ri_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic i_clk,      // clock of the domain being reset
    input  logic i_rst_n,    // asynchronous reset request, active low
    input  logic i_test_en,  // scan test: pass i_rst_n through
    output logic o_rst_n     // reset for the domain, released synchronously
);

  logic [STAGES-1:0] sync_r;

  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      sync_r <= '0;
    end else begin
      sync_r <= {sync_r[STAGES-2:0], 1'b1};
    end
  end

  // The AND keeps the output low for as long as the request is low, also before the
  // first clock edge when the flops start from an unknown state and no falling edge of
  // the request has been seen (a request that starts low, driven by another reset cell).
  assign o_rst_n = i_test_en ? i_rst_n : (sync_r[STAGES-1] && i_rst_n);

  // ------------------------------------------------------------ parameter checks
  if (STAGES < 2) begin : g_stages_check
    $error("ri_reset_sync: STAGES must be at least 2");
  end

`ifndef SYNTHESIS
  // Deassertion takes STAGES edges: once the first stage is low, the output stays low
  // for STAGES samples. The properties sample internal state only, so the reset
  // request itself stays a purely asynchronous net.
  a_release :
  assert property (@(posedge i_clk) !i_test_en && !sync_r[0] |-> !o_rst_n [* STAGES])
  else $error("ri_reset_sync: reset released early");
  a_order :
  assert property (@(posedge i_clk) !i_test_en && o_rst_n |-> sync_r[0])
  else $error("ri_reset_sync: output released before the first stage");
`endif

endmodule
