// ri_tb_cmn_fifo: ri_fifo against a queue model. Three FIFOs (depth 1, 4 and 5, the last
// two with parity) take random pushes, pops and flushes; every cycle the test checks
// pop valid and data (first-word fall-through), push ready (low only when full), count
// and that o_parity_err stays low on clean traffic. The FIFO has no injection input, so
// a failing-parity pop cannot be produced from outside; only the clean side is checked.
module ri_tb_cmn_fifo (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  logic [2:0] sub_done;
  int         sub_errs [3];

  ri_tb_cmn_fifo_one #(.DEPTH(1), .PARITY(1'b0), .SEED_OFS(11))
    u_d1 (.i_run(i_run), .o_done(sub_done[0]), .o_errs(sub_errs[0]));
  ri_tb_cmn_fifo_one #(.DEPTH(4), .PARITY(1'b1), .SEED_OFS(22))
    u_d4 (.i_run(i_run), .o_done(sub_done[1]), .o_errs(sub_errs[1]));
  ri_tb_cmn_fifo_one #(.DEPTH(5), .PARITY(1'b1), .SEED_OFS(33))
    u_d5 (.i_run(i_run), .o_done(sub_done[2]), .o_errs(sub_errs[2]));

  assign o_done = &sub_done;
  assign o_errs = sub_errs[0] + sub_errs[1] + sub_errs[2];
endmodule
