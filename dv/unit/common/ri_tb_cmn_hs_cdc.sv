// ri_tb_cmn_hs_cdc: ri_hs_cdc between two unrelated clocks, in both speed ratios (fast
// source / slow destination and the reverse). The source presents random words with
// random gaps and holds each until accepted; the destination takes them with random
// backpressure. Every word must arrive exactly once and in order, the destination word
// must stay stable while it waits, and all words must arrive before the watchdog.
module ri_tb_cmn_hs_cdc (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  logic [1:0] sub_done;
  int         sub_errs [2];

  ri_tb_cmn_hs_cdc_one #(.SRC_HALF_PS(1730), .DST_HALF_PS(5110))
    u_fast_src (.i_run(i_run), .o_done(sub_done[0]), .o_errs(sub_errs[0]));
  ri_tb_cmn_hs_cdc_one #(.SRC_HALF_PS(4870), .DST_HALF_PS(1390))
    u_slow_src (.i_run(i_run), .o_done(sub_done[1]), .o_errs(sub_errs[1]));

  assign o_done = &sub_done;
  assign o_errs = sub_errs[0] + sub_errs[1];
endmodule
