// ri_popcount: number of set bits of i_data, as a balanced adder tree (pairs of
// partial counts added level by level, log2(WIDTH) adder levels).
// Latency: combinational. No handshake.
module ri_popcount #(
    parameter  int unsigned WIDTH = 16,
    localparam int unsigned CNT_W = $clog2(WIDTH + 1)
) (
    input  logic [WIDTH-1:0] i_data,  // bits to count
    output logic [CNT_W-1:0] o_count  // set bits, 0..WIDTH
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam int unsigned LEAVES = 1 << LEVELS;

  logic [LEAVES-1:0] data_pad;
  // Heap-ordered tree: node k sums nodes 2k and 2k+1; leaf LEAVES+j is bit j; root 1.
  logic [ CNT_W-1:0] node_cnt [2*LEAVES];

  assign data_pad    = LEAVES'(i_data);
  assign node_cnt[0] = '0;

  for (genvar j = 0; j < LEAVES; j++) begin : g_leaf
    assign node_cnt[LEAVES+j] = CNT_W'(data_pad[j]);
  end

  for (genvar k = 1; k < LEAVES; k++) begin : g_node
    assign node_cnt[k] = node_cnt[2*k] + node_cnt[2*k+1];
  end

  assign o_count = node_cnt[1];

  // ------------------------------------------------------------ parameter checks
  if (WIDTH < 1) begin : g_width_check
    $error("ri_popcount: WIDTH must be at least 1");
  end

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(i_data)) begin
      assert (32'(o_count) == $countones(i_data))
      else $error("ri_popcount: count does not match the data");
    end
  end
`endif

endmodule
