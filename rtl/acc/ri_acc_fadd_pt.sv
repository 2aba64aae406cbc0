// ri_acc_fadd_pt: one binary32 addition of the BF16 quad reduction with absent operands.
// With both operands present the result is fadd(a, b) (ri_fp32_add); with one present it
// is that operand unchanged (the numerics chapter: an absent position passes the other
// operand through, without flushing or canonicalizing it); with none the result is absent.
// Poison is the OR of the present operands' poison.
// Latency: STAGES cycles of i_en, like ri_fp32_add; the pass-through operand and the
// presence and poison bits are delayed by the same number of registers. No reset: the
// caller tracks which stage holds a group.
module ri_acc_fadd_pt #(
    parameter int unsigned STAGES = 2
) (
    input  logic        i_clk,
    input  logic        i_en,   // advance the pipeline
    // operands
    input  logic        i_va,   // a present
    input  logic [31:0] i_a,
    input  logic        i_pa,   // a poisoned
    input  logic        i_vb,   // b present
    input  logic [31:0] i_b,
    input  logic        i_pb,   // b poisoned
    // result, STAGES cycles later
    output logic        o_v,    // result present
    output logic [31:0] o_s,
    output logic        o_p
);

  logic [31:0] sum;

  ri_fp32_add #(
      .STAGES(STAGES)
  ) u_add (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  (i_a),
      .i_b  (i_b),
      .o_sum(sum)
  );

  // Side path: the single present operand, whether both are present, the result's
  // presence and poison, delayed with the adder.
  typedef struct packed {
    logic        both;
    logic        v;
    logic        p;
    logic [31:0] one;
  } side_t;

  side_t side_in;
  side_t side_q  [STAGES+1];

  assign side_in.both = i_va && i_vb;
  assign side_in.v    = i_va || i_vb;
  assign side_in.p    = (i_va && i_pa) || (i_vb && i_pb);
  assign side_in.one  = i_va ? i_a : i_b;
  assign side_q[0]    = side_in;

  for (genvar k = 1; k <= STAGES; k++) begin : g_dly
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        side_q[k] <= side_q[k-1];
      end
    end
  end

  assign o_v = side_q[STAGES].v;
  assign o_p = side_q[STAGES].p;
  assign o_s = side_q[STAGES].both ? sum : side_q[STAGES].one;

  // ------------------------------------------------------------ parameter checks
  if (STAGES < 1 || STAGES > 3) begin : g_bad_stages
    $error("ri_acc_fadd_pt: STAGES must be 1, 2 or 3");
  end

endmodule
