// t_wpois: weight poison per value (compute dataflow chapter, Poison: a product is
// poisoned when its weight value is; weight stream decoder chapter, Tile fields: the
// tile's poison[j] is value j's, as read from its 64-bit sub-words). 60 % of the tiles
// carry poisoned values: all of them, those up to or from a random cut (a sub-word
// boundary inside the tile) or, for half of them, a run of values and random others. The
// stream goes through every packing path in turn, the scheduler drained between them:
// INT8 slots, BF16 (Vision-inference quads on slots 16q + 4c, Sensor-hub one product per
// cycle), INT4 W4A8 and W4A16. The harness checks o_mac_wpoison of every valid slot
// against the model, so a slot is poisoned exactly when its own value is. Required in
// every phase: tiles with clean and poisoned values generated, and slots of their clean
// values (expected unpoisoned).
task automatic t_wpois();
  int unsigned njobs;
  watchdog         = 4000000;
  njobs            = SENSOR ? 400 : 800;
  gen.pat_mode     = PM_MIXED;
  gen.poison_pct   = 60;
  gen.mixed_pct    = 50;
  gen.empty_pct    = 15;
  gen.null_job_pct = 5;
  gen.max_entries  = 4;
  gap_pct          = 20;
  long_gap_pm      = 4;
  for (int unsigned ph = 0; ph < 4; ph++) begin
    int unsigned m0;
    int unsigned c0;
    string       tag;
    m0 = gen.n_mix_tiles;
    c0 = model.n_mixclean;
    case (ph)
      0: tag = "wpois INT8";
      1: begin
        tag         = "wpois BF16";
        layer.dtype = DT_BF16;
        model.dtype = DT_BF16;
        gen.bf16    = 1'b1;
        gen.ks      = KSB;
        gen.row_pct = 30;
      end
      2: begin
        tag         = "wpois W4A8";
        gen.row_pct = 0;
        int4_setup(1'b0);
      end
      default: begin
        tag         = "wpois W4A16";
        gen.row_pct = 30;
        int4_setup(1'b1);
      end
    endcase
    run_jobs(njobs);
    report(tag);
    $display("%s: %0d tiles with clean and poisoned values, %0d clean slots of such tiles", tag,
             gen.n_mix_tiles - m0, model.n_mixclean - c0);
    require(gen.n_mix_tiles > m0, {tag, ": tiles with clean and poisoned values"});
    require(model.n_mixclean > c0, {tag, ": clean values of tiles with poisoned values"});
  end
  require(n_issued > 0 && n_acc_tiles == gen.n_tiles, "every generated tile taken");
  require(n_mac == n_issued && n_acc == n_issued, "every group at the MAC and accumulator");
endtask
