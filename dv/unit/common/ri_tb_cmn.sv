// ri_tb_cmn: unit-test top of the common cells. +TEST=<name> selects one cell test
// (fifo, hs_cdc, sync, reset_sync, reg_slice, secded, rr_arb, popcount, lzc, ram, clk_gate);
// +SEED=<n> seeds the random generator. Each cell test is its own module, idle unless
// selected; it counts its errors and raises done. This top owns the watchdog and prints
// the single RESULT line.
module ri_tb_cmn;
  localparam int unsigned WATCHDOG_T = 200_000_000;

  string test_name;
  int    seed;
  logic  [10:0] run;
  logic  [10:0] done;
  int    errs [11];
  string names [11] = '{"fifo", "hs_cdc", "sync", "reset_sync", "reg_slice", "secded",
                        "rr_arb", "popcount", "lzc", "ram", "clk_gate"};

  ri_tb_cmn_fifo       u_fifo       (.i_run(run[0]),  .o_done(done[0]),  .o_errs(errs[0]));
  ri_tb_cmn_hs_cdc     u_hs_cdc     (.i_run(run[1]),  .o_done(done[1]),  .o_errs(errs[1]));
  ri_tb_cmn_sync       u_sync       (.i_run(run[2]),  .o_done(done[2]),  .o_errs(errs[2]));
  ri_tb_cmn_reset_sync u_reset_sync (.i_run(run[3]),  .o_done(done[3]),  .o_errs(errs[3]));
  ri_tb_cmn_reg_slice  u_reg_slice  (.i_run(run[4]),  .o_done(done[4]),  .o_errs(errs[4]));
  ri_tb_cmn_secded     u_secded     (.i_run(run[5]),  .o_done(done[5]),  .o_errs(errs[5]));
  ri_tb_cmn_rr_arb     u_rr_arb     (.i_run(run[6]),  .o_done(done[6]),  .o_errs(errs[6]));
  ri_tb_cmn_popcount   u_popcount   (.i_run(run[7]),  .o_done(done[7]),  .o_errs(errs[7]));
  ri_tb_cmn_lzc        u_lzc        (.i_run(run[8]),  .o_done(done[8]),  .o_errs(errs[8]));
  ri_tb_cmn_ram        u_ram        (.i_run(run[9]),  .o_done(done[9]),  .o_errs(errs[9]));
  ri_tb_cmn_clk_gate   u_clk_gate   (.i_run(run[10]), .o_done(done[10]), .o_errs(errs[10]));

  initial begin
    int sel;
    run = '0;
    sel = -1;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    foreach (names[i]) if (names[i] == test_name) sel = i;
    if (sel < 0) begin
      $display("RESULT: FAIL unknown or missing +TEST=%s", test_name);
      $finish;
    end
    $display("test %s seed %0d", test_name, seed);
    #1;
    run[sel] = 1'b1;
    fork
      begin
        wait (done[sel] === 1'b1);
        if (errs[sel] == 0) $display("RESULT: PASS");
        else $display("RESULT: FAIL %s: %0d errors", test_name, errs[sel]);
      end
      begin
        #(WATCHDOG_T);
        $display("RESULT: FAIL %s: watchdog after %0d time units", test_name, WATCHDOG_T);
      end
    join_any
    $finish;
  end
endmodule
