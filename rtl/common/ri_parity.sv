// ri_parity: even parity of WIDTH bits: o_parity is the XOR of every bit, so the word
// together with its parity bit has an even number of ones.
// Latency: combinational. No handshake.
module ri_parity #(
    parameter int unsigned WIDTH = 32
) (
    input  logic [WIDTH-1:0] i_data,   // protected bits
    output logic             o_parity  // even parity bit
);

  assign o_parity = ^i_data;

  // ------------------------------------------------------------ parameter checks
  if (WIDTH < 1) begin : g_width_check
    $error("ri_parity: WIDTH must be at least 1");
  end

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(i_data)) begin
      assert (($countones(i_data) % 2 == 1) == o_parity)
      else $error("ri_parity: parity does not match the data");
    end
  end
`endif

endmodule
