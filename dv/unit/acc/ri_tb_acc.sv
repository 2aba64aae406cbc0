// ri_tb_acc: unit testbench of the reduction network and accumulator buffer
// (ri_acc_top), written from the accumulator, numerics and dataflow chapters and the
// port contract of ri_acc_top. The DUT sits on ri_tb_acc_if; the test class chosen by
// +TEST= (fwd, random, wrap, reset, flush, inject, inject_every; BF16: bf16, bf16_dist,
// bf16_flush, bf16_reset; both types with command overlap: mix; INT4 layers: int4_fwd,
// int4_w8, int4_w16, int4_wrap, int4_inject; the report queue: errq; FP8 quad sums: fp8,
// fp8_dist, fp8_flush) drives it through the
// per-cycle harness, with expected values from the reference model only. +SEED=n seeds
// the generator. The last line is RESULT: PASS or RESULT: FAIL <reason>; the harness
// fails the test at its cycle watchdog.
module ri_tb_acc;
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_tb_acc_cfg_pkg::*;
  import ri_tb_acc_pkg::*;

  ri_tb_acc_if u_if ();

  ri_acc_top #(
      .CFG(CFG)
  ) u_dut (
      .i_clk            (u_if.clk),
      .i_rst_n          (u_if.rst_n),
      .i_test_en        (u_if.test_en),
      .i_csr            (u_if.csr),
      .i_valid          (u_if.valid),
      .i_prod           (u_if.prod),
      .i_prod_poison    (u_if.prod_poison),
      .i_grp_valid      (u_if.grp_valid),
      .i_grp            (u_if.grp),
      .i_slot_valid     (u_if.slot_valid),
      .i_row            (u_if.row),
      .o_bank_full      (u_if.bank_full),
      .i_bank_release   (u_if.bank_release),
      .i_bank_release_id(u_if.bank_release_id),
      .i_drain_valid    (u_if.drain_valid),
      .i_drain_bank     (u_if.drain_bank),
      .i_drain_entry    (u_if.drain_entry),
      .o_drain_valid    (u_if.drain_rsp_valid),
      .o_drain_data     (u_if.drain_data),
      .o_drain_poison   (u_if.drain_poison),
      .i_flush          (u_if.flush),
      .o_idle           (u_if.idle),
      .o_upd_idle       (u_if.upd_idle),
      .o_err            (u_if.err),
      .o_err_drain      (u_if.err_drain),
      .o_ce             (u_if.ce),
      .o_inj_done       (u_if.inj_done)
  );

  assign u_if.err_hold = u_dut.errq_hold;

  initial begin
    u_if.clk = 1'b0;
    forever #5 u_if.clk = ~u_if.clk;
  end

  initial begin
    int unsigned       seed;
    string             test;
    ri_tb_acc_harness  h;
    ri_tb_acc_t_fwd    t_fwd;
    ri_tb_acc_t_random t_random;
    ri_tb_acc_t_wrap   t_wrap;
    ri_tb_acc_t_reset  t_reset;
    ri_tb_acc_t_flush  t_flush;
    ri_tb_acc_t_inject t_inject;
    ri_tb_acc_t_inject_every t_inject_every;
    ri_tb_acc_t_bf16   t_bf16;
    ri_tb_acc_t_mix    t_mix;
    ri_tb_acc_t_int4   t_int4;
    ri_tb_acc_t_errq   t_errq;
    ri_tb_acc_t_fp8    t_fp8;
    u_if.rst_n        = 1'b0;
    u_if.test_en      = 1'b0;
    u_if.valid        = 1'b0;
    u_if.grp_valid    = 1'b0;
    u_if.drain_valid  = 1'b0;
    u_if.bank_release = 1'b0;
    u_if.flush        = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    void'($urandom(seed));
    $display("ri_tb_acc: seed %0d", seed);
    case (test)
      "fwd": begin
        t_fwd = new(u_if);
        h = t_fwd;
      end
      "random": begin
        t_random = new(u_if);
        h = t_random;
      end
      "wrap": begin
        t_wrap = new(u_if);
        h = t_wrap;
      end
      "reset": begin
        t_reset = new(u_if);
        h = t_reset;
      end
      "flush": begin
        t_flush = new(u_if);
        h = t_flush;
      end
      "inject": begin
        t_inject = new(u_if);
        h = t_inject;
      end
      "inject_every": begin
        t_inject_every = new(u_if);
        h = t_inject_every;
      end
      "bf16", "bf16_dist", "bf16_flush", "bf16_reset": begin
        t_bf16 = new(u_if, test);
        h = t_bf16;
      end
      "mix": begin
        t_mix = new(u_if);
        h = t_mix;
      end
      "int4_fwd", "int4_w8", "int4_w16", "int4_wrap", "int4_inject": begin
        t_int4 = new(u_if, test);
        h = t_int4;
      end
      "errq": begin
        t_errq = new(u_if);
        h = t_errq;
      end
      "fp8", "fp8_dist", "fp8_flush": begin
        t_fp8 = new(u_if, test);
        h = t_fp8;
      end
      default: begin
        $display("RESULT: FAIL unknown test %s", test);
        $finish;
      end
    endcase
    h.main();
  end

endmodule
