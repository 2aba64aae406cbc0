// t_fp8: FP8 traffic (dataflow chapter, Slot grouping (FP8); numerics chapter, FP8: quad
// sums and accumulation exactly in the BF16 order) checked through drains against the
// model's binary32 accumulation, the quad sums (p0 + p1) + (p2 + p3) formed with the C
// binary32 reference from products fmul8 of the FP8 cell bench's C reference. The
// operand formats are drawn from the seed. Vision-inference: groups of one to four quads
// of pairwise different rows on INT8 slot indices 8q + 2c (twice the BF16 quad rate);
// Sensor-hub: one cycle per half of a quad (indices 0 and 2, bpos = 2h, qlast on the last
// half), quads whose last half waits. Every test keeps the FP32 spacing (no row of a bank
// entry updated in two consecutive cycles) and updates rows at every other distance.
//   fp8:        random pixel groups (pass sizes, entry locality, gaps, markers, specials:
//               zeros, the largest values, E5M2 infinities, NaNs; subnormal operands,
//               cancellation, poison), drained and released by the post-processor engine.
//   fp8_dist:   one entry per pass, dense: every row at distances 2, 3, 4, ...
//   fp8_flush:  fp8 traffic cut by i_flush at random points; every entry reads +0.0 until
//               updated again.
class ri_tb_acc_t_fp8 extends ri_tb_acc_t_bf16;
  function new(input virtual ri_tb_acc_if v, input string name);
    super.new(v, name);
  endfunction

  virtual task run();
    int unsigned npg;
    bf_on       = 1'b1;
    f8_on       = 1'b1;
    f8_act_e5m2 = 1'($urandom_range(0, 1));
    f8_wt_e5m2  = 1'($urandom_range(0, 1));
    $display("  FP8: activations %s, weights %s", f8_act_e5m2 ? "E5M2" : "E4M3",
             f8_wt_e5m2 ? "E5M2" : "E4M3");
    case (test_name)
      "fp8_dist": begin
        bf_one_entry = 1'b1;
        bf_pg_left   = SENSOR ? 400 : 150;
        settle();
        for (int unsigned d = 2; d <= FDIST_MAX; d++)
          require(n_fdist[d] >= 20, $sformatf("20 row updates at distance %0d", d));
        require(n_partial >= 20, "20 groups near one with other rows of the entry");
        if (!SENSOR) require(n_fq[4] >= 20, "20 four-quad groups");
      end
      "fp8_flush": begin
        for (int k = 0; k < 12; k++) begin
          bf_pg_left = 1000;
          cut_point();
          do_flush();
        end
        bf_pg_left = SENSOR ? 20 : 8;
        settle();
        require(n_releases >= 8, "pixel groups released after the last cut");
        if (SENSOR) require(n_open_cut >= 3, "3 cuts inside an open quad");
      end
      default: begin
        npg = SENSOR ? 600 : 80;
        void'($value$plusargs("PG=%d", npg));
        bf_pg_left = npg;
        settle();
        require(n_pg == npg, $sformatf("%0d pixel groups", npg));
        require(n_releases == npg, "every bank released");
        for (int unsigned d = 2; d <= FDIST_MAX; d++)
          require(n_fdist[d] >= 10, $sformatf("10 row updates at distance %0d", d));
        require(n_qnan != 0 && n_qzero != 0, "quad sums NaN and zero");
        require(n_poison_words != 0, "poisoned words drained");
        if (SENSOR) require(n_qhold >= 10 && n_fh2 >= 50,
                            "10 quads whose last half waited, 50 quads of two halves");
        else require(n_fq[1] >= 20 && n_fq[2] >= 20 && n_fq[3] >= 20 && n_fq[4] >= 20,
                     "20 groups of each quad count");
      end
    endcase
    $display("  FP8: row distance 1..%0d+: %p; partial %0d; groups of 1..4 quads %0d/%0d/%0d/%0d",
             FDIST_MAX, n_fdist, n_partial, n_fq[1], n_fq[2], n_fq[3], n_fq[4]);
    $display("  FP8: two-half quads %0d, sums nan %0d inf %0d zero %0d, held %0d, cuts %0d",
             n_fh2, n_qnan, n_qinf, n_qzero, n_qhold, n_open_cut);
  endtask
endclass
