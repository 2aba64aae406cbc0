// ri_tb_cmn_popcount: ri_popcount exhaustively for widths 1, 3, 8 and 13, randomly for 64
// and 256, against $countones.
module ri_tb_cmn_popcount (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  logic [5:0] sub_done;
  int         sub_errs [6];

  ri_tb_cmn_popcount_one #(
      .WIDTH(1)
  ) u_w1 (
      .i_run (i_run),
      .o_done(sub_done[0]),
      .o_errs(sub_errs[0])
  );
  ri_tb_cmn_popcount_one #(
      .WIDTH(3)
  ) u_w3 (
      .i_run (i_run),
      .o_done(sub_done[1]),
      .o_errs(sub_errs[1])
  );
  ri_tb_cmn_popcount_one #(
      .WIDTH(8)
  ) u_w8 (
      .i_run (i_run),
      .o_done(sub_done[2]),
      .o_errs(sub_errs[2])
  );
  ri_tb_cmn_popcount_one #(
      .WIDTH(13)
  ) u_w13 (
      .i_run (i_run),
      .o_done(sub_done[3]),
      .o_errs(sub_errs[3])
  );
  ri_tb_cmn_popcount_one #(
      .WIDTH(64)
  ) u_w64 (
      .i_run (i_run),
      .o_done(sub_done[4]),
      .o_errs(sub_errs[4])
  );
  ri_tb_cmn_popcount_one #(
      .WIDTH(256)
  ) u_w256 (
      .i_run (i_run),
      .o_done(sub_done[5]),
      .o_errs(sub_errs[5])
  );

  assign o_done = &sub_done;
  assign o_errs = sub_errs.sum();
endmodule
