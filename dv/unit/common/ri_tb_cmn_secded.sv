// ri_tb_cmn_secded: ri_secded_enc / ri_secded_dec for DW 65 and 33 (see
// ri_tb_cmn_secded_one).
module ri_tb_cmn_secded (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  logic [1:0] sub_done;
  int         sub_errs [2];

  ri_tb_cmn_secded_one #(.DW(65), .CW_EXP(8))
    u_dw65 (.i_run(i_run), .o_done(sub_done[0]), .o_errs(sub_errs[0]));
  ri_tb_cmn_secded_one #(.DW(33), .CW_EXP(7))
    u_dw33 (.i_run(i_run), .o_done(sub_done[1]), .o_errs(sub_errs[1]));

  assign o_done = &sub_done;
  assign o_errs = sub_errs[0] + sub_errs[1];
endmodule
