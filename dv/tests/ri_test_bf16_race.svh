// ri_test_bf16_race: the race "back-to-back FP32 updates to one accumulator across a run
// of absent tiles" (requirements, acceptance). BF16 matrix multiplies whose block rows
// hold tiles with one non-empty row only (row b mod 4 of block row b), separated by runs
// of absent tiles: consecutive groups of a segment then update the same accumulator
// (bank, entry, row), and the scheduler must space them (compute dataflow, FP32
// spacing). The outputs are checked against the model as in every test. A probe on the
// accumulator's input interface (hierarchical reference into the DUT) records, for every
// BF16 quad sum (Vision-inference: each quad of a group; Sensor-hub: the cycle of a
// quad's last product), its (bank, entry, row) and cycle. The test fails when no two
// quad sums of one accumulator arrived exactly two cycles apart (the race never
// happened) and when two arrived in consecutive cycles (the spacing rule was broken).
class ri_test_bf16_race extends ri_test_feat_layer;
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
          ri_log::error($sformatf({"two BF16 quad sums of bank %0d entry %0d row %0d ",
                                   "reached the accumulator in consecutive cycles"},
                                  bank, entry, row));
      end
    end
    last_upd[key] = cyc;
  endfunction

  task probe();
    while (probing) begin
      @(posedge env.axi_vif.clk);
      if (ri_tb_top.u_dut.u_acc.i_grp_valid && ri_tb_top.u_dut.u_acc.i_grp.dtype &&
          !ri_tb_top.u_dut.u_acc.i_grp.marker) begin
        grp_t gi = ri_tb_top.u_dut.u_acc.i_grp;
        if (CFG.NUM_SLOTS >= 32) begin
          for (int q = 0; q < 2; q++) begin
            int row = -1;
            for (int c = 0; c < 4; c++) begin
              int s = 16 * q + 4 * c;
              if (ri_tb_top.u_dut.u_acc.i_slot_valid[s]) row = ri_tb_top.u_dut.u_acc.i_row[s];
            end
            if (row >= 0) note(gi.bank, gi.entry, row, env.cycle());
          end
        end else if (gi.qlast) begin
          note(gi.bank, gi.entry, ri_tb_top.u_dut.u_acc.i_row[0], env.cycle());
        end
      end
    end
  endtask

  // Rewrites the weights: block row b keeps only its row b mod 4, with one non-zero per
  // tile (so every quad is a single product and also Sensor-hub quads of the same row
  // would follow each other in consecutive cycles without the spacing), and tiles come in
  // runs of present and absent tile columns (the generator's SP_RUNS presence).
  virtual function void feat_hook(ri_layer l, ri_wmat w, ref byte unsigned act[]);
    for (int r = 0; r < w.m; r++)
      for (int k = 0; k < w.k; k++)
        if ((r % 4) != ((r / 4) % 4) || (k % 4) != ((k / 4 + r / 4) % 4))
          w.set16(r, k, 16'h0000);
  endfunction

  virtual task body();
    int adj = 0;
    read_args();
    g.dtype = DT_BF16;
    g.out_fmt = 1;
    g.fix_mode = MODE_MATMUL;
    g.fix_act = ACT_NONE;
    g.max_hw = (CFG.NUM_LANES < 16) ? 3 : 5;
    g.max_c = (CFG.NUM_LANES < 16) ? 32 : 96;
    g.max_m = (CFG.NUM_LANES < 16) ? 8 : 16;
    probing = 1;
    fork
      probe();
    join_none
    for (int i = 0; i < nlayers; i++) begin
      ri_layer l;
      void'(g.draw(l));
      // at least two K-slices' worth of tile columns, so runs of absent tiles fit
      if (l.in_c < CFG.WIN_CH) begin
        l.in_c = CFG.WIN_CH + $urandom_range(8);
        l.in_pix_pitch = 2 * l.cp();
        l.in_row_pitch = l.in_pix_pitch * l.in_w;
      end
      spm_next = 0;
      l = queue_feat(l, ri_gen_wmat::SP_RUNS);
      submit();
      adj += env.model.st_bf_adj;
      sample_feat(l, int'(ri_gen_wmat::SP_RUNS));
      ri_log::info($sformatf("model: %0d groups, %0d consecutive same-row groups",
                             env.model.st_groups, env.model.st_bf_adj));
      wait_done();
    end
    probing = 0;
    ri_log::info($sformatf({"probe: %0d BF16 quad sums, %0d pairs two cycles apart on one ",
                            "accumulator, %0d in consecutive cycles"}, n_quads, n_dist2,
                           n_dist1));
    if (adj == 0) ri_log::error("the layers hold no consecutive groups of one row (test error)");
    if (n_quads == 0) ri_log::error("probe saw no BF16 quad sum at the accumulator");
    if (n_dist2 == 0)
      ri_log::error("race not provoked: no two updates of one accumulator two cycles apart");
  endtask
endclass
