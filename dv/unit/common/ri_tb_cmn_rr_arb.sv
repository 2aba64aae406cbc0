// ri_tb_cmn_rr_arb: ri_rr_arb with N = 5 and N = 8 (see ri_tb_cmn_rr_arb_one).
module ri_tb_cmn_rr_arb (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  logic [1:0] sub_done;
  int         sub_errs [2];

  ri_tb_cmn_rr_arb_one #(.N(5)) u_n5 (.i_run(i_run), .o_done(sub_done[0]), .o_errs(sub_errs[0]));
  ri_tb_cmn_rr_arb_one #(.N(8)) u_n8 (.i_run(i_run), .o_done(sub_done[1]), .o_errs(sub_errs[1]));

  assign o_done = &sub_done;
  assign o_errs = sub_errs[0] + sub_errs[1];
endmodule
