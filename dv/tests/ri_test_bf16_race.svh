// ri_test_bf16_race: the race "back-to-back FP32 updates to one accumulator across a run
// of absent tiles" (requirements, acceptance). The outputs are checked against the model
// as in every test. A probe on the accumulator's input interface (hierarchical reference
// into the DUT) records, for every BF16 quad sum (Vision-inference: each quad of a
// group; Sensor-hub: the cycle of a quad's last product), its (bank, entry, row) and
// cycle. The test fails when no two quad sums of one accumulator arrived exactly two
// cycles apart (the race never happened) and when two arrived in consecutive cycles (the
// spacing rule was broken; compute dataflow chapter, FP32 spacing).
// Vision-inference: BF16 matrix multiplies whose block rows hold tiles with one non-empty
// row only (row b mod 4 of block row b), separated by runs of absent tiles: consecutive
// groups of a segment then update the same accumulator (bank, entry, row), and the
// scheduler must space them.
// Sensor-hub: a BF16 K-slice is two tile columns and a group is one quad issued one
// product per cycle (dataflow chapter, slot grouping BF16 and Sensor-hub timing), so a
// segment has no room for an absent tile between two of its tiles; the accumulator is
// instead hit back to back across K-slices. Matrix multiplies with two block rows and six
// K-slices: block row 0 is dense in the even K-slices and absent in the odd ones (its 16
// products per tile give the window time to fill the next K-slice), block row 1 keeps
// one row with one non-zero per present tile, present in tile column 2s of an even
// K-slice s and 2s+3 of the odd K-slice s+1. The last quad of K-slice s (block row 1) and
// the first quad of K-slice s+1 (block row 1 again, block row 0 being absent there) are
// single products on one accumulator with the absent tiles 2s+1, 2s+2 of block row 1 and
// the absent tiles of block row 0 between them: without the spacing their sums would
// reach the accumulator in consecutive cycles. The test counts these pairs in the issue
// order the dataflow chapter defines (loop nest, segments in block-row order) and fails
// when the stimulus holds none.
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

  // Vision-inference: rewrites the weights: block row b keeps only its row b mod 4, with
  // one non-zero per tile (so every quad is a single product), and tiles come in runs of
  // present and absent tile columns (the generator's SP_RUNS presence).
  // Sensor-hub: the pattern of the header (sh_row: the row block row 1 keeps).
  int sh_row;
  ri_wmat last_w;  // the weights of the last layer, after the rewrite
  virtual function void feat_hook(ri_layer l, ri_wmat w, ref byte unsigned act[]);
    last_w = w;
    if (CFG.NUM_SLOTS >= 32) begin
      for (int r = 0; r < w.m; r++)
        for (int k = 0; k < w.k; k++)
          if ((r % 4) != ((r / 4) % 4) || (k % 4) != ((k / 4 + r / 4) % 4))
            w.set16(r, k, 16'h0000);
      return;
    end
    for (int r = 0; r < w.m; r++)
      for (int k = 0; k < w.k; k++) begin
        int t = k / 4;  // tile column
        int s = t / 2;  // K-slice (two BF16 tile columns)
        bit [15:0] v = 16'h0000;
        if (r < 4 && (s % 2) == 0) v = ri_gen_wmat::bf_normal();
        if (r == 4 + sh_row && (k % 4) == (t % 4) && t == (((s % 2) == 0) ? 2 * s : 2 * s + 1))
          v = ri_gen_wmat::bf_normal();
        w.set16(r, k, v);
      end
  endfunction

  // Sensor-hub: pairs of quad sums on one accumulator that follow each other in issue
  // order, are single products (one cycle each) and have absent tiles of their block row
  // between them: the back-to-back updates across a run of absent tiles that the
  // scheduler must space. Issue order (dataflow chapter): per pixel group, per K-slice,
  // block rows in order, tiles in column order, rows in increasing order.
  function int sh_pairs(ri_layer l, ri_wmat w);
    int ks = CFG.WIN_CH / 8;
    int nkc = w.tile_cols();
    int last_b = -1;
    int last_r = -1;
    int last_t = -1;
    int last_n = 0;
    int n = 0;
    for (int s = 0; s * ks < nkc; s++)
      for (int b = 0; b < w.block_rows(); b++)
        for (int t = s * ks; t < s * ks + ks && t < nkc; t++)
          for (int r = 0; r < 4; r++) begin
            int nnz = 0;
            for (int c = 0; c < 4; c++) if (w.nz(4 * b + r, 4 * t + c)) nnz++;
            if (nnz == 0) continue;
            if (b == last_b && r == last_r && nnz == 1 && last_n == 1 && t > last_t + 1) n++;
            last_b = b;
            last_r = r;
            last_t = t;
            last_n = nnz;
          end
    return n * ((l.pixels() + CFG.NUM_LANES - 1) / CFG.NUM_LANES);
  endfunction

  // Sensor-hub layer: BF16 matrix multiply, 48 input channels (twelve tile columns, six
  // K-slices), 8 output channels (two block rows), 8 to 12 pixels (two or three pixel
  // groups), packed pitches.
  function ri_layer sh_layer();
    ri_layer l = new();
    l.mode = MODE_MATMUL;
    l.dtype = DT_BF16;
    l.out_fmt = 1;
    l.act = ACT_NONE;
    l.in_h = $urandom_range(3, 2);
    l.in_w = 4;
    l.in_c = 48;
    l.out_h = l.in_h;
    l.out_w = l.in_w;
    l.out_c = 8;
    l.in_pix_pitch = 2 * l.cp();
    l.in_row_pitch = l.in_pix_pitch * l.in_w;
    l.out_pix_pitch = 2 * l.out_c;
    l.out_row_pitch = l.out_pix_pitch * l.out_w;
    l.pad_value = 0;
    return l;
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
      if (CFG.NUM_SLOTS >= 32) begin
        void'(g.draw(l));
        // at least two K-slices' worth of tile columns, so runs of absent tiles fit
        if (l.in_c < CFG.WIN_CH) begin
          l.in_c = CFG.WIN_CH + $urandom_range(8);
          l.in_pix_pitch = 2 * l.cp();
          l.in_row_pitch = l.in_pix_pitch * l.in_w;
        end
      end else begin
        l = sh_layer();
        sh_row = $urandom_range(3);
      end
      spm_next = 0;
      l = queue_feat(l, ri_gen_wmat::SP_RUNS);
      submit();
      sample_feat(l, int'(ri_gen_wmat::SP_RUNS));
      if (CFG.NUM_SLOTS >= 32) begin
        adj += env.model.st_bf_adj;
        ri_log::info($sformatf("model: %0d groups, %0d consecutive same-row groups",
                               env.model.st_groups, env.model.st_bf_adj));
      end else begin
        int np = sh_pairs(l, last_w);
        adj += np;
        ri_log::info($sformatf({"model: %0d groups; stimulus: %0d pairs of single-product ",
                                "quads on one accumulator across absent tiles"},
                               env.model.st_groups, np));
      end
      wait_done();
    end
    probing = 0;
    ri_log::info($sformatf({"probe: %0d BF16 quad sums, %0d pairs two cycles apart on one ",
                            "accumulator, %0d in consecutive cycles"}, n_quads, n_dist2,
                           n_dist1));
    if (adj == 0)
      ri_log::error("the layers hold no back-to-back updates of one accumulator (test error)");
    if (n_quads == 0) ri_log::error("probe saw no BF16 quad sum at the accumulator");
    if (n_dist2 == 0)
      ri_log::error("race not provoked: no two updates of one accumulator two cycles apart");
  endtask
endclass
