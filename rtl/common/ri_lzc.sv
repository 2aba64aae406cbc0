// ri_lzc: leading-zero count from the MSB of i_data, as a binary tree of
// (all-zero, count) pairs: a node's count is its upper half's count, or the upper
// half's width plus the lower half's count when the upper half is all zero.
// o_count is WIDTH and o_zero is high when i_data is zero.
// Latency: combinational (log2(WIDTH) mux levels). No handshake.
// Checks: none here. A combinational immediate check of the count is evaluated before the
// tree has settled in some simulator builds (coverage instrumentation reorders it), so each
// user checks the count where it registers a result from it (ri_fp32_add, on i_clk).
module ri_lzc #(
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned CNT_W = $clog2(WIDTH + 1)
) (
    input  logic [WIDTH-1:0] i_data,   // value to scan from the MSB
    output logic [CNT_W-1:0] o_count,  // leading zeros, 0..WIDTH
    output logic             o_zero    // i_data is zero
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned TCNT_W = LEVELS + 1;

  // i_data at the top, then a one and zeros below: the count of an all-zero input
  // stops at the padding one, giving exactly WIDTH.
  logic [LEAVES-1:0] data_pad;
  // Heap-ordered tree: node k combines its upper half 2k and lower half 2k+1; leaf
  // LEAVES+j is padded bit LEAVES-1-j (bits counted from the MSB); root 1.
  logic              node_zero[2*LEAVES];
  logic [TCNT_W-1:0] node_cnt [2*LEAVES];

  if (LEAVES > WIDTH) begin : g_pad
    assign data_pad = LEAVES'({i_data, 1'b1}) << (LEAVES - WIDTH - 1);
    assign o_zero   = (i_data == '0);
  end else begin : g_nopad
    assign data_pad = i_data;
    assign o_zero   = node_zero[1];
  end

  assign node_zero[0] = 1'b0;
  assign node_cnt[0]  = '0;

  for (genvar j = 0; j < LEAVES; j++) begin : g_leaf
    assign node_zero[LEAVES+j] = !data_pad[LEAVES-1-j];
    assign node_cnt[LEAVES+j]  = TCNT_W'(!data_pad[LEAVES-1-j]);
  end

  for (genvar k = 1; k < LEAVES; k++) begin : g_node
    // Width of each child of node k.
    localparam int unsigned HALF = LEAVES >> ($clog2(2 * k + 1) - 1);
    assign node_zero[k] = node_zero[2*k] && node_zero[2*k+1];
    assign node_cnt[k]  = node_zero[2*k] ? TCNT_W'(HALF + 32'(node_cnt[2*k+1])) : node_cnt[2*k];
  end

  assign o_count = CNT_W'(node_cnt[1]);

  // ------------------------------------------------------------ parameter checks
  if (WIDTH < 1) begin : g_width_check
    $error("ri_lzc: WIDTH must be at least 1");
  end

endmodule
