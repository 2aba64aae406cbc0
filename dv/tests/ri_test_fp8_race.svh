// ri_test_fp8_race: the race "back-to-back FP32 updates to one accumulator across a run of
// absent tiles" (requirements, acceptance) with FP8 slot groups (dataflow chapter, Slot
// grouping (FP8): FP32 spacing and order). Outputs are checked against the model as in
// every test. A probe on the accumulator's input interface (hierarchical reference into
// the DUT, as the BF16 race test does) records, for every FP8 quad sum, its (bank, entry,
// row) and cycle: Vision-inference, each quad q of a group (FP8 slots 4q..4q+3, INT8 slot
// indices 8q + 2c); Sensor-hub, the cycle of a quad's last half (grp.qlast). The test fails
// when no two quad sums of one accumulator arrived exactly two cycles apart (the race never
// happened), when two arrived in consecutive cycles (the spacing rule was broken) and when
// the stimulus holds no pair of quads of one accumulator that follow each other in a
// segment with absent tiles between them.
// Stimulus: FP8 matrix multiplies of E4M3 or E5M2 operands (+PAIR) with at least three
// K-slices of tile columns; block row b keeps only row b mod 4, one non-zero per tile,
// and tiles come in runs of present and absent tile columns, so consecutive groups of a
// segment are single quads of one accumulator (each a group of its own, since a group
// never holds a row twice) with runs of absent tiles between them; at Sensor-hub each
// such quad is one half, one cycle.
class ri_test_fp8_race extends ri_test_fp8;
  longint last_upd[longint];
  int     n_dist2;
  int     n_dist1;
  int     n_quads;
  bit     probing;

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  function void note(int bank, int entry, int row, longint cyc);
    longint key = longint'(bank) * 1024 + entry * 4 + row;
    n_quads++;
    if (last_upd.exists(key)) begin
      if (cyc - last_upd[key] == 2) n_dist2++;
      if (cyc - last_upd[key] == 1) begin
        n_dist1++;
        if (n_dist1 <= 5)
          ri_log::error($sformatf({"two FP8 quad sums of bank %0d entry %0d row %0d ",
                                   "reached the accumulator in consecutive cycles"},
                                  bank, entry, row));
      end
    end
    last_upd[key] = cyc;
  endfunction

  task probe();
    while (probing) begin
      @(posedge env.axi_vif.clk);
      if (ri_tb_top.u_dut.u_acc.i_grp_valid && ri_tb_top.u_dut.u_acc.i_grp.fp8 &&
          !ri_tb_top.u_dut.u_acc.i_grp.marker) begin
        grp_t gi = ri_tb_top.u_dut.u_acc.i_grp;
        if (CFG.NUM_SLOTS >= 32) begin
          for (int q = 0; q < 4; q++) begin
            int row = -1;
            for (int c = 0; c < 4; c++) begin
              int s = 8 * q + 2 * c;
              if (ri_tb_top.u_dut.u_acc.i_slot_valid[s]) row = ri_tb_top.u_dut.u_acc.i_row[s];
            end
            if (row >= 0) note(gi.bank, gi.entry, row, env.cycle());
          end
        end else if (gi.qlast) begin
          int row = -1;
          for (int k = 0; k < 2; k++)
            if (ri_tb_top.u_dut.u_acc.i_slot_valid[2 * k]) row = ri_tb_top.u_dut.u_acc.i_row[2 * k];
          if (row >= 0) note(gi.bank, gi.entry, row, env.cycle());
        end
      end
    end
  endtask

  // Block row b keeps row b mod 4, one non-zero per tile (column position (t + b) mod 4 of
  // tile column t), on the SP_RUNS presence of the generator.
  ri_wmat last_w;
  virtual function void feat_hook(ri_layer l, ri_wmat w, ref byte unsigned act[]);
    last_w = w;
    for (int r = 0; r < w.m; r++)
      for (int k = 0; k < w.k; k++)
        if ((r % 4) != ((r / 4) % 4) || (k % 4) != ((k / 4 + r / 4) % 4)) w.set(r, k, 0);
  endfunction

  // Pairs of quads of one accumulator that follow each other within a segment (one block
  // row, one K-slice of WIN_CH/4 tile columns) with at least one absent tile between them,
  // times the pixel groups.
  function int stim_pairs(ri_layer l, ri_wmat w);
    int ks = CFG.WIN_CH / 4;
    int nkc = w.tile_cols();
    int n = 0;
    for (int s = 0; s * ks < nkc; s++)
      for (int b = 0; b < w.block_rows(); b++) begin
        int last_t = -1;
        int last_r = -1;
        for (int t = s * ks; t < s * ks + ks && t < nkc; t++)
          for (int r = 0; r < 4; r++) begin
            bit any = 0;
            for (int c = 0; c < 4; c++) if (w.nz(4 * b + r, 4 * t + c)) any = 1;
            if (!any) continue;
            if (r == last_r && t > last_t + 1) n++;
            last_r = r;
            last_t = t;
          end
      end
    return n * ((l.pixels() + CFG.NUM_LANES - 1) / CFG.NUM_LANES);
  endfunction

  virtual task body();
    int adj = 0;
    read_fp8_args();
    g.fp8 = 1;
    g.fix_mode = MODE_MATMUL;
    g.fix_act = ACT_NONE;
    g.max_hw = (CFG.NUM_LANES < 16) ? 3 : 5;
    g.max_c = (CFG.NUM_LANES < 16) ? 64 : 192;
    g.max_m = (CFG.NUM_LANES < 16) ? 16 : 32;
    probing = 1;
    fork
      probe();
    join_none
    for (int i = 0; i < nlayers; i++) begin
      ri_layer l;
      int np;
      set_formats(i);
      void'(g.draw(l));
      // at least three K-slices of tile columns
      if (l.in_c < 3 * CFG.WIN_CH) begin
        l.in_c = 3 * CFG.WIN_CH + $urandom_range(8);
        l.in_pix_pitch = l.cp();
        l.in_row_pitch = l.in_pix_pitch * l.in_w;
      end
      spm_next = 0;
      l = queue_feat(l, ri_gen_wmat::SP_RUNS);
      submit();
      sample_feat(l, int'(ri_gen_wmat::SP_RUNS));
      np = stim_pairs(l, last_w);
      adj += np;
      ri_log::info($sformatf({"model: %0d groups, %0d consecutive same-row groups; stimulus: ",
                              "%0d quad pairs of one accumulator across absent tiles"},
                             env.model.st_groups, env.model.st_f8_adj, np));
      wait_done();
    end
    probing = 0;
    ri_log::info($sformatf({"probe: %0d FP8 quad sums, %0d pairs two cycles apart on one ",
                            "accumulator, %0d in consecutive cycles"}, n_quads, n_dist2,
                           n_dist1));
    if (adj == 0)
      ri_log::error("the layers hold no back-to-back updates of one accumulator (test error)");
    if (n_quads == 0) ri_log::error("probe saw no FP8 quad sum at the accumulator");
    if (n_dist2 == 0)
      ri_log::error("race not provoked: no two updates of one accumulator two cycles apart");
  endtask
endclass
