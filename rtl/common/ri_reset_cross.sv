// ri_reset_cross: a reset request from another clock domain, as a level of this domain.
// The request is caught by ri_reset_sync (its asynchronous-reset flops clear at once, so a
// request pulse that no i_clk edge sees is still caught and held low until two edges after
// it ends) and then passes a two-flop ri_sync, so o_rst_n both falls and rises only on
// i_clk edges and can feed this domain's logic like any synchronized level. The
// asynchronous-reset flops of ri_reset_sync are the only asynchronous use of the request.
// Latency (i_clk edges, one synchronizer stage resolving late adds one): assertion 2-3
// after the request falls, release 4-5 after it rises. o_rst_n is low for at least one
// edge after any request pulse that meets the flops' minimum reset pulse width.
// i_test_en bypasses the asynchronous-reset flops (scan); the two synchronizer flops stay.
module ri_reset_cross (
    input  logic i_clk,      // clock of the domain that takes the request
    input  logic i_rst_n,    // reset request of the other domain, asynchronous, active low
    input  logic i_test_en,  // scan test: bypass the asynchronous-reset flops
    output logic o_rst_n     // request as a level of this domain, active low
);

  logic capt_n;  // request caught, released two edges after the request

  ri_reset_sync #(
      .STAGES(2)
  ) u_capture (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .o_rst_n  (capt_n)
  );

  // A synchronizer of a level: it has no reset of its own, its flops take the caught
  // request within two edges.
  ri_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_d    (capt_n),
      .o_q    (o_rst_n)
  );

`ifndef SYNTHESIS
  // Every edge that samples the caught request low is followed, two edges later, by an
  // edge that samples the output low: no caught request is lost.
  a_caught :
  assert property (@(posedge i_clk) !capt_n |-> ##2 !o_rst_n)
  else $error("ri_reset_cross: caught request not passed on");
`endif

endmodule
