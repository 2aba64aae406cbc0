// t_bf16: BF16 layers (dataflow chapter, Slot grouping (BF16)) against the BF16 grouping
// of the model: quads in stream order, a second quad only of the same segment and another
// row, never two segments in a group; Vision-inference slot placement on indices 16q + 4c
// (weights, poison, window columns 4 * tcol + c, row tags, zero row tags elsewhere);
// Sensor-hub one item per non-zero with bpos / qlast, job_last / pg_last on the segment's
// last item; the BF16 K-slice of WIN_CH / 8 tile columns. FP32 spacing is checked at every
// issue (check_spacing): no two groups (Sensor-hub: qlast items) sharing an accumulator
// (bank, entry, row) in consecutive cycles, and no delay of a group without that
// dependence once its tiles were taken. Modes:
//   bf16        mixed patterns and segments, random bundles and gaps, then full bundles
//   bf16_rows   tiles with one non-empty row out of three (many same-row neighbours:
//               one-quad groups and dep groups), full bundles
//   bf16_dense  0xFFFF tiles, full segments, full bundles (two-quad groups back to back)
//   bf16_flush  bf16 traffic with i_flush at random points
task automatic t_bf16(input string mode);
  int unsigned njobs;
  watchdog         = 1500000;
  njobs            = SENSOR ? 600 : 1500;
  layer.dtype      = DT_BF16;
  model.dtype      = DT_BF16;
  gen.bf16         = 1'b1;
  gen.ks           = KSB;
  gen.pat_mode     = PM_MIXED;
  gen.empty_pct    = 15;
  gen.null_job_pct = 5;
  gen.max_entries  = 4;
  gap_pct          = 20;
  long_gap_pm      = 4;
  case (mode)
    "bf16_rows": begin
      gen.row_pct = 100;
      gen.nrows   = 3;
      gen.max_entries = 2;
      max_bundle  = 1'b1;
    end
    "bf16_dense": begin
      gen.pat_mode = PM_DENSE;
      gen.full_seg = 1'b1;
      gen.empty_pct = 0;
      gen.null_job_pct = 0;
      max_bundle   = 1'b1;
      njobs        = njobs / 2;
    end
    "bf16_flush": begin
      for (int unsigned k = 0; k < 100; k++) begin
        jobs_left = 1000000;
        run($urandom_range(5, 400));
        flush_req = 1'b1;
        run(1);
      end
      jobs_left = 0;
      flush_req = 1'b1;
      run(2);
    end
    default: gen.row_pct = 30;
  endcase
  run_jobs(njobs);
  if (mode == "bf16") begin
    max_bundle = 1'b1;
    run_jobs(njobs);
  end
  report(mode);
  $display("%s: BF16 %0d two-quad groups, %0d closed by a same-row quad, %0d dep (model);",
           mode, model.n_two, model.n_same_row, model.n_dep);
  $display("%s: %0d dep issued, %0d of them two cycles after their predecessor; %0d %s %0d",
           mode, n_dep_seen, n_dep_wait, n_b2b_check, "back-to-back checks, bubbles", n_bubble);
  // a flush drops tiles and groups in flight: the totals hold only without flushes
  if (mode != "bf16_flush") begin
    require(n_issued > 0 && n_acc_tiles == gen.n_tiles, "every generated tile taken");
    require(n_mac == n_issued && n_acc == n_issued, "every group at the MAC and accumulator");
  end
  // bf16_rows makes most neighbours dependent (its goal is dep coverage): not required there
  if (mode != "bf16_rows")
    require(n_b2b_check >= 100, "100 issues checked for needless spacing");
  if (mode == "bf16_flush")
    require(n_flush >= 100 && n_dropped > 0, "flushes with groups in flight");
  if (mode == "bf16" || mode == "bf16_rows") begin
    require(n_dep_seen >= 20 && n_dep_wait >= 10,
            "dep groups, some right behind their predecessor");
    if (!SENSOR) require(model.n_two >= 100 && model.n_same_row >= 20,
                         "two-quad groups and groups closed by a same-row quad");
  end
  if (mode == "bf16") require(model.n_marker > 0 && model.n_pois > 0, "markers and poison");
  if (mode == "bf16_dense" && !SENSOR) require(model.n_two >= 100, "two-quad groups");
endtask
