// t_int4: INT4 layers (numerics chapter, INT4 weights; dataflow chapter, Weight groups
// (INT4); accumulator chapter, INT4 layers), checked through drains of the running sums
// against the model's partials and folds (smul with this bench's C reference, fadd with
// the binary32 reference), with o_bank_full at the sum write of the pg_last group.
//   int4_fwd:    directed, W4A8 then W4A16 (one-quad groups; Sensor-hub one product): a
//                group without gend d = 1..8 cycles after a gend group of its entry (d = 1
//                is outside the scheduler's spacing; the unit forwards the emptied partial
//                there too), gend after gend at d = 2..8 (every sum forwarding distance
//                and the RAM), gend d = 1..6 after a group without gend, null tiles with
//                and without present partials, rows never present (their sums drain as
//                +0.0), W4A16 gend the cycle after a group of another row (late forward).
//   int4_w8:     random W4A8 pixel groups (entry locality, gaps, markers, gend, null
//                tiles, special and poisoned scales, poisoned products), drained by the
//                post-processor engine.
//   int4_w16:    the same for W4A16 (quad sums, FP32 spacing of the partials).
//   int4_wrap:   W4A8 partials at -2^31 exactly, wrapped past -2^31 and past +2^31 - 1,
//                and zero, folded with scales of both signs.
//   int4_inject: W4A8 sum words injected (inj_target INJ_ACC) at a fold's sum write: two
//                flips read back by a later fold from the RAM (ERR_ACC_UE on entry
//                e + E/2, new sum poisoned), one flip read back corrected (o_ce), two flips
//                found by the drain, two flips overwritten by a fold within forwarding
//                distance (clean).
class ri_tb_acc_t_int4 extends ri_tb_acc_harness;
  function new(input virtual ri_tb_acc_if v, input string name);
    super.new(v, name);
  endfunction

  // one W4A8 group to (b, e): INT8 products in every row, or a null tile (marker)
  task send4(input bit b, input int unsigned e, input bit gend, input bit null_t = 1'b0,
             input bit pg_last = 1'b0);
    mk_group(b, e, pg_last, null_t);
    i4_set(n_g, gend);
    step();
  endtask

  // one W4A16 group to (b, e) with one quad in row r (Sensor-hub: one product), or a null
  // tile (marker)
  task send4f(input bit b, input int unsigned e, input int unsigned r, input bit gend,
              input bit null_t = 1'b0, input bit pg_last = 1'b0);
    sq_item_t it;
    if (null_t) begin
      bf_clear_slots();
      n_grp        = 1'b1;
      n_g          = bf_grp(b, e);
      n_g.marker   = 1'b1;
      n_g.pg_last  = pg_last;
      n_g.job_last = pg_last;
    end else if (SENSOR) begin
      mk_bquad_s(b, e, pg_last, pg_last, r);
      if (sq.size() != 1) fail("testbench: a one-product quad expected");
      it = sq.pop_front();
      bf_clear_slots();
      n_grp    = 1'b1;
      n_g      = it.g;
      n_sv[0]  = 1'b1;
      n_row[0] = it.r;
      for (int p = 0; p < L; p++) begin
        n_prod[0][p]  = it.p[p];
        n_ppois[0][p] = it.pp[p];
      end
      n_bmask = sq_mask;
      n_bsum  = sq_sum;
      n_bpois = sq_pois;
    end else begin
      mk_bgroup_v(b, e, pg_last, 1'b0, 1, r, (r + 1) % 4);
    end
    i4_set(n_g, gend);
    step();
  endtask

  task close_bank(input bit b, input bit fp);
    if (fp) send4f(b, E / 2 - 1, 0, 1'b0, 1'b1, 1'b1);
    else send4(b, E / 2 - 1, 1'b0, 1'b1, 1'b1);
  endtask

  task dir_w8(input bit b);
    // a group without gend at distance d after a gend group of its entry, then folded
    for (int unsigned d = 1; d <= 8; d++) begin
      send4(b, 1, 1'b0);
      send4(b, 1, 1'b0);
      send4(b, 1, 1'b1);
      idle_cycles(d - 1);
      send4(b, 1, 1'b0);
      idle_cycles(2);
      send4(b, 1, 1'b1);
      idle_cycles(3);
    end
    // gend after gend at every distance: the sum read-after-write
    for (int unsigned d = 2; d <= 8; d++) begin
      repeat (3) begin
        send4(b, 2, 1'b1);
        idle_cycles(d - 1);
      end
      idle_cycles(4);
    end
    // gend at distance d after a group without gend (partial forwarding into the fold)
    for (int unsigned d = 1; d <= 6; d++) begin
      send4(b, 3, 1'b0);
      idle_cycles(d - 1);
      send4(b, 3, 1'b1);
      idle_cycles(2);
    end
    // null tiles: on an entry with no partial (no fold), after partials (fold)
    send4(b, 4, 1'b1, 1'b1);
    idle_cycles(3);
    send4(b, 4, 1'b0);
    send4(b, 4, 1'b1, 1'b1);
    idle_cycles(3);
    // two entries interleaved back to back, gend on both
    repeat (6) begin
      send4(b, 5, 1'b1);
      send4(b, 6, 1'b1);
      send4(b, 5, 1'b0);
      send4(b, 6, 1'b0);
    end
    send4(b, 5, 1'b1);
    send4(b, 6, 1'b1);
    idle_cycles(3);
  endtask

  task dir_w16(input bit b);
    // a group without gend at distance d after a gend group (d = 1: another row)
    for (int unsigned d = 1; d <= 8; d++) begin
      send4f(b, 1, 0, 1'b0);
      idle_cycles(1);
      send4f(b, 1, 1, 1'b1);
      idle_cycles(d - 1);
      send4f(b, 1, (d == 1) ? 2 : 1, 1'b0);
      idle_cycles(2);
      send4f(b, 1, 3, 1'b1);
      idle_cycles(3);
    end
    // gend after gend at every distance (same row)
    for (int unsigned d = 2; d <= 8; d++) begin
      repeat (3) begin
        send4f(b, 2, 0, 1'b1);
        idle_cycles(d - 1);
      end
      idle_cycles(4);
    end
    // gend at distance d after a group without gend: another row (d = 1, late forward)
    // or the same row (d >= 2)
    for (int unsigned d = 1; d <= 6; d++) begin
      send4f(b, 3, 2, 1'b0);
      idle_cycles(d - 1);
      send4f(b, 3, (d == 1) ? 1 : 2, 1'b1);
      idle_cycles(2);
    end
    // rows 2 and 3 of entry 4 never present: their sums drain as +0.0
    send4f(b, 4, 0, 1'b0);
    send4f(b, 4, 1, 1'b1);
    idle_cycles(2);
    send4f(b, 4, 1, 1'b0);
    idle_cycles(1);
    send4f(b, 4, 0, 1'b1, 1'b1);
    idle_cycles(3);
    // null tile without partials
    send4f(b, 5, 0, 1'b1, 1'b1);
    idle_cycles(3);
  endtask

  task run_fwd();
    i4_d1_ok     = 1'b1;
    i4_spec_pct  = 10;
    i4_scp_pct   = 5;
    g_sv_pct     = 60;
    g_prefix_pct = 20;
    g_pois_pct   = 20;
    g_ext_pct    = 20;
    bf_pm_pct    = 0;  // one position per quad (one product per Sensor-hub quad)
    bf_cancel_pct = 0;
    bf_hold_pct  = 0;
    bf_pois_pct  = 10;
    for (int i = 0; i < 2; i++) begin
      wait_free(1'(i));
      dir_w8(1'(i));
      close_bank(1'(i), 1'b0);
    end
    settle();
    for (int i = 0; i < 2; i++) begin
      wait_free(1'(i));
      dir_w16(1'(i));
      close_bank(1'(i), 1'b1);
    end
    settle();
    for (int unsigned d = 1; d <= 8; d++)
      require(n_pg_dist[d] >= 2, $sformatf("a group without gend at distance %0d after gend", d));
    for (int unsigned d = 2; d <= 8; d++)
      require(n_gg_dist[d] >= 4, $sformatf("gend after gend at distance %0d", d));
    require(n_late >= 2, "W4A16 gend the cycle after a group of another row");
    require(model.n_fold_none >= 2 && model.n_fold_abs >= 4, "folds with absent rows");
    require(n_null >= 4, "null tiles");
    require(n_pg == 4, "four pixel groups");
  endtask

  task run_random(input bit fp);
    int unsigned npg;
    i4_on = 1'b1;
    npg   = fp ? (SENSOR ? 300 : 60) : (SENSOR ? 120 : 40);
    void'($value$plusargs("PG=%d", npg));
    if (fp) begin
      bf_on      = 1'b1;
      bf_pg_left = npg;
    end else begin
      cp_on      = 1'b1;
      cp_pg_left = npg;
    end
    while ((fp ? bf_pg_left : cp_pg_left) != 0) begin
      // per pixel group, new INT4 knobs
      i4_gend_pct = $urandom_range(5, 60);
      i4_null_pct = $urandom_range(0, 30);
      i4_spec_pct = $urandom_range(0, 20);
      i4_scp_pct  = $urandom_range(0, 10);
      repeat (200) step();
    end
    settle();
    require(n_pg == npg, $sformatf("%0d pixel groups", npg));
    require(n_releases == npg, "every bank released");
    for (int unsigned d = 2; d <= 8; d++) begin
      require(n_pg_dist[d] >= 3, $sformatf("3 groups at distance %0d after a gend", d));
      require(n_gg_dist[d] >= 2, $sformatf("2 gend groups at distance %0d after a gend", d));
    end
    require(model.n_t_nan != 0 && model.n_t_inf != 0 && model.n_t_zero != 0,
            "products t NaN, infinite and zero");
    require(model.n_t_pois != 0 && n_poison_words != 0, "poisoned t and poisoned sums drained");
    require(model.n_fold_none != 0 && model.n_fold_abs != 0 && n_null != 0,
            "folds with absent rows and null tiles");
    require(model.n_sum_ram != 0, "folds reading the sum from the RAM");
    if (fp) require(n_late != 0, "W4A16 gend the cycle after a group of another row");
  endtask

  task run_wrap();
    int unsigned n;
    logic [3:0][15:0] sc;
    i4_spec_pct = 0;
    i4_scp_pct  = 0;
    n = 32'h8000_0000 / (S * 16384);  // groups of S products 2^14 to reach 2^31
    wait_free(0);
    // row 0: exactly 2^31 = -2^31; row 1: past it; row 2: negative past -2^31; row 3: 0
    for (int unsigned i = 0; i < n; i++) begin
      mk_group_const(0, 3, 0, 32'sd16384);
      i4_set(n_g, 1'b0);
      step();
    end
    for (int unsigned i = 0; i < n + n / 8; i++) begin
      mk_group_const(0, 3, 1, 32'sd16384);
      i4_set(n_g, 1'b0);
      step();
    end
    for (int unsigned i = 0; i < n + n / 16; i++) begin
      mk_group_const(0, 3, 2, -32'sd16256);
      i4_set(n_g, 1'b0);
      step();
    end
    require(model.p4d[0][3][0][0] == 32'h8000_0000, "partial at -2^31");
    require(model.p4d[0][3][1][0][31] == 1'b1 && model.p4d[0][3][2][0][31] == 1'b0,
            "partials wrapped past both ends of the INT32 range");
    require(model.p4d[0][3][3][0] == 32'h0, "a present partial of zero");
    // fold with a null tile: scales negative, positive, with 8 significant bits
    mk_group(0, 3, 1'b0, 1'b1);
    i4_set(n_g, 1'b1);
    sc = {16'hBFFF, 16'h3F81, 16'hC07F, 16'h3FFF};
    n_g.scale     = sc;
    n_g.sc_poison = 1'b0;
    step();
    idle_cycles(4);
    // an entry with every row at -2^31
    for (int unsigned i = 0; i < 4 * n; i++) begin
      mk_group_const(0, 4, i % 4, 32'sd16384);
      i4_set(n_g, 1'b0);
      step();
    end
    require(model.p4d[0][4][0][0] == 32'h8000_0000 && model.p4d[0][4][3][0] == 32'h8000_0000,
            "every row at -2^31");
    send4(0, 4, 1'b1, 1'b1);
    idle_cycles(4);
    close_bank(0, 1'b0);
    settle();
  endtask

  task arm(input logic [CW-1:0] f);
    set_inj(1'b1, 1'b0, INJ_ACC, f);
    idle_cycles(3);
  endtask

  task run_inject();
    i4_spec_pct = 0;
    i4_scp_pct  = 0;
    g_pois_pct  = 0;
    wait_free(0);
    // two flips, read back by a fold from the RAM
    send4(0, 1, 1'b0);
    idle_cycles(12);
    arm(two_flips());
    send4(0, 1, 1'b1);
    idle_cycles(14);
    send4(0, 1, 1'b0);
    idle_cycles(3);
    send4(0, 1, 1'b1);
    idle_cycles(14);
    // one flip, read back corrected by a fold
    arm(one_flip($urandom_range(0, CW - 1)));
    send4(0, 2, 1'b1);
    idle_cycles(14);
    send4(0, 2, 1'b1);
    idle_cycles(14);
    // two flips found by the drain
    arm(two_flips());
    send4(0, 3, 1'b1);
    idle_cycles(14);
    // two flips overwritten by a fold three cycles later (forwarded, clean)
    arm(two_flips());
    send4(0, 4, 1'b1);
    idle_cycles(2);
    send4(0, 4, 1'b1);
    idle_cycles(14);
    close_bank(0, 1'b0);
    settle();
    require(n_i4_inj == 4 && n_inj_seen == 4, "four sum writes injected");
    require(n_ue_exp == 2 && n_err_seen == 2, "two uncorrectable sum reports");
    require(n_ce_exp == 1, "one corrected sum read");
  endtask

  virtual task run();
    i4_on = 1'b1;
    case (test_name)
      "int4_fwd":    run_fwd();
      "int4_w8":     run_random(1'b0);
      "int4_w16":    run_random(1'b1);
      "int4_wrap":   run_wrap();
      "int4_inject": run_inject();
      default:       fail($sformatf("unknown INT4 test %s", test_name));
    endcase
    $display("  INT4: gend %0d (null %0d), folds of rows %0d, absent rows %0d, empty folds %0d,",
             n_gend, n_null, model.n_fold, model.n_fold_abs, model.n_fold_none,
             " late %0d, sum RAM reads %0d, scales special %0d", n_late, model.n_sum_ram,
             n_scale_spec);
    $display("  INT4: t NaN %0d inf %0d zero %0d poisoned %0d", model.n_t_nan, model.n_t_inf,
             model.n_t_zero, model.n_t_pois);
    $display("  INT4: group after gend by distance %p; gend after gend %p", n_pg_dist,
             n_gg_dist);
  endtask
endclass
