// t_bf16: BF16 traffic (dataflow chapter, Slot grouping (BF16); numerics chapter, BF16
// products and sums) checked through drains against the model's binary32 accumulation
// with the C reference. Vision-inference: one- and two-quad groups on the cell mapping
// (index 16q + 4c); Sensor-hub: one product per cycle with grp.bpos / grp.qlast, quads
// whose last product waits. Every test keeps the FP32 spacing (no row of a bank entry
// updated in two consecutive cycles) and updates rows at every other distance.
//   bf16:       random pixel groups (random pass sizes, entry locality, gaps, markers,
//               specials, products near 2^-126, cancellation, poison), drained and
//               released by the post-processor engine.
//   bf16_dist:  one entry per pass, dense, so every row is updated at distances 2, 3, 4,
//               ... and in long runs two cycles apart, and groups with other rows of the
//               same entry sit in between (partial-row groups back to back with two-quad
//               ones).
//   bf16_flush: bf16 traffic cut by i_flush at random points (Sensor-hub: also inside an
//               open quad); every entry must read +0.0 until updated again.
//   bf16_reset: the same with a reset of 1 to 4 cycles.
class ri_tb_acc_t_bf16 extends ri_tb_acc_harness;
  function new(input virtual ri_tb_acc_if v, input string name);
    super.new(v, name);
  endfunction

  // waits until a Sensor-hub quad is open (a product held), or a random number of cycles
  task cut_point();
    int unsigned n;
    n = $urandom_range(30, 1200);
    if (SENSOR && $urandom_range(0, 1) == 0) begin
      while (!(bf_open && sq.size() != 0) && n != 0) begin
        step();
        n--;
      end
      if (bf_open) n_open_cut++;
    end else begin
      idle_cycles(n);
    end
  endtask

  virtual task run();
    int unsigned npg;
    bf_on = 1'b1;
    case (test_name)
      "bf16_dist": begin
        bf_one_entry = 1'b1;
        bf_pg_left   = SENSOR ? 400 : 150;
        settle();
        for (int unsigned d = 2; d <= FDIST_MAX; d++)
          require(n_fdist[d] >= 20, $sformatf("20 row updates at distance %0d", d));
        require(n_ed1 >= 20, "20 groups right after a group with other rows of the entry");
        require(n_partial >= 20, "20 groups near one with other rows of the entry");
        if (!SENSOR) require(n_q2 >= 50, "50 two-quad groups");
      end
      "bf16_flush", "bf16_reset": begin
        for (int k = 0; k < 12; k++) begin
          bf_pg_left = 1000;
          cut_point();
          if (test_name == "bf16_flush") do_flush();
          else do_reset($urandom_range(1, 4));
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
        require(n_qnan != 0 && n_qinf != 0 && n_qzero != 0 && n_qtiny != 0,
                "quad sums NaN, infinite, zero and below 2^-124");
        require(n_poison_words != 0, "poisoned words drained");
        if (SENSOR) require(n_qhold >= 10, "10 quads whose last product waited");
        else require(n_q1 >= 50 && n_q2 >= 50, "50 one-quad and 50 two-quad groups");
      end
    endcase
    $display("  BF16: row distance 1..%0d+: %p; entry distance 1 (other rows) %0d, partial %0d",
             FDIST_MAX, n_fdist, n_ed1, n_partial);
    $display("  BF16: quads %0d/%0d (1/2), products %0d, sums nan %0d inf %0d zero %0d tiny %0d,",
             n_q1, n_q2, n_bprod, n_qnan, n_qinf, n_qzero, n_qtiny,
             " held %0d, cuts in open quads %0d", n_qhold, n_open_cut);
  endtask
endclass
