// ri_tb_cmn_lzc: ri_lzc exhaustively for widths 1, 2, 5, 8 and 12, randomly for 32, 64
// and 256 (see ri_tb_cmn_lzc_one).
module ri_tb_cmn_lzc (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  logic [7:0] sub_done;
  int         sub_errs [8];

  ri_tb_cmn_lzc_one #(
      .WIDTH(1)
  ) u_w1 (
      .i_run (i_run),
      .o_done(sub_done[0]),
      .o_errs(sub_errs[0])
  );
  ri_tb_cmn_lzc_one #(
      .WIDTH(2)
  ) u_w2 (
      .i_run (i_run),
      .o_done(sub_done[1]),
      .o_errs(sub_errs[1])
  );
  ri_tb_cmn_lzc_one #(
      .WIDTH(5)
  ) u_w5 (
      .i_run (i_run),
      .o_done(sub_done[2]),
      .o_errs(sub_errs[2])
  );
  ri_tb_cmn_lzc_one #(
      .WIDTH(8)
  ) u_w8 (
      .i_run (i_run),
      .o_done(sub_done[3]),
      .o_errs(sub_errs[3])
  );
  ri_tb_cmn_lzc_one #(
      .WIDTH(12)
  ) u_w12 (
      .i_run (i_run),
      .o_done(sub_done[4]),
      .o_errs(sub_errs[4])
  );
  ri_tb_cmn_lzc_one #(
      .WIDTH(32)
  ) u_w32 (
      .i_run (i_run),
      .o_done(sub_done[5]),
      .o_errs(sub_errs[5])
  );
  ri_tb_cmn_lzc_one #(
      .WIDTH(64)
  ) u_w64 (
      .i_run (i_run),
      .o_done(sub_done[6]),
      .o_errs(sub_errs[6])
  );
  ri_tb_cmn_lzc_one #(
      .WIDTH(256)
  ) u_w256 (
      .i_run (i_run),
      .o_done(sub_done[7]),
      .o_errs(sub_errs[7])
  );

  assign o_done = &sub_done;
  assign o_errs = sub_errs.sum();
endmodule
