// ri_tb_cmn_ram: ri_ram_1p and ri_ram_1r1w, each at a small size (flop branch) and above
// the macro threshold of 4,096 bits (see ri_tb_cmn_ram_1p_one, ri_tb_cmn_ram_1r1w_one).
module ri_tb_cmn_ram (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  logic [3:0] sub_done;
  int         sub_errs [4];

  ri_tb_cmn_ram_1p_one #(.WIDTH(20), .DEPTH(37))
    u_1p_small (.i_run(i_run), .o_done(sub_done[0]), .o_errs(sub_errs[0]));
  ri_tb_cmn_ram_1p_one #(.WIDTH(73), .DEPTH(128))
    u_1p_large (.i_run(i_run), .o_done(sub_done[1]), .o_errs(sub_errs[1]));
  ri_tb_cmn_ram_1r1w_one #(.WIDTH(9), .DEPTH(16))
    u_2p_small (.i_run(i_run), .o_done(sub_done[2]), .o_errs(sub_errs[2]));
  ri_tb_cmn_ram_1r1w_one #(.WIDTH(66), .DEPTH(100))
    u_2p_large (.i_run(i_run), .o_done(sub_done[3]), .o_errs(sub_errs[3]));

  assign o_done = &sub_done;
  assign o_errs = sub_errs.sum();
endmodule
