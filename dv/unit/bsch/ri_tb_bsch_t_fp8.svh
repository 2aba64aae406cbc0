// t_fp8: FP8 layers (dataflow chapter, Slot grouping (FP8)) against the FP8 grouping of
// the model: quads in stream order; Vision-inference groups of one to four quads of
// pairwise different rows of one segment, quad q position c on INT8 slot index 8q + 2c
// (the byte in [7:0] of the weight, its poison, window column 4 * tcol + c in bytes, row
// tag; zero row tags elsewhere), a dense tile one group; Sensor-hub one cycle per half of a
// quad with a non-zero (positions 2h and 2h + 1 on indices 0 and 2, bpos = 2h, qlast on the
// quad's last half), job_last and pg_last on the segment's last item; every group with
// fp8, dtype INT8 and the layer's act_e5m2 and wt_e5m2; the INT8 K-slice of WIN_CH / 4
// tile columns. Segments of one job may be issued interleaved (pick_group). FP32 spacing
// at every issue (check_spacing); no needless delay of a Sensor-hub quad without
// dependence. The operand formats are drawn from the seed. Modes:
//   fp8         mixed patterns and segments, random bundles and gaps, then full bundles
//   fp8_rows    tiles with one non-empty row out of three (same-row neighbours: groups
//               closed early and dep groups), full bundles
//   fp8_dense   0xFFFF tiles, full segments, full bundles (four-quad groups back to back;
//               Sensor-hub two halves per quad)
//   fp8_flush   fp8 traffic with i_flush at random points
task automatic t_fp8(input string mode);
  int unsigned njobs;
  watchdog         = 1500000;
  njobs            = SENSOR ? 600 : 1500;
  layer.dtype      = DT_INT8;
  layer.fp8        = 1'b1;
  layer.act_e5m2   = 1'($urandom_range(1));
  layer.wt_e5m2    = 1'($urandom_range(1));
  model.dtype      = DT_INT8;
  model.f8         = 1'b1;
  model.act_e5m2   = layer.act_e5m2;
  model.wt_e5m2    = layer.wt_e5m2;
  gen.bf16         = 1'b0;
  gen.ks           = KS;
  gen.pat_mode     = PM_MIXED;
  gen.empty_pct    = 15;
  gen.null_job_pct = 5;
  gen.max_entries  = 4;
  gap_pct          = 20;
  long_gap_pm      = 4;
  $display("%s: activations %s, weights %s", mode, layer.act_e5m2 ? "E5M2" : "E4M3",
           layer.wt_e5m2 ? "E5M2" : "E4M3");
  case (mode)
    "fp8_rows": begin
      gen.row_pct = 100;
      gen.nrows   = 3;
      gen.max_entries = 2;
      max_bundle  = 1'b1;
    end
    "fp8_dense": begin
      gen.pat_mode = PM_DENSE;
      gen.full_seg = 1'b1;
      gen.empty_pct = 0;
      gen.null_job_pct = 0;
      max_bundle   = 1'b1;
      njobs        = njobs / 2;
    end
    "fp8_flush": begin
      gen.row_pct = 30;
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
  if (mode == "fp8") begin
    max_bundle = 1'b1;
    run_jobs(njobs);
  end
  report(mode);
  $display("%s: FP8 groups of 1/2/3/4 quads %0d/%0d/%0d/%0d, %0d closed by a same-row quad, %s",
           mode, model.n_f8q[1], model.n_f8q[2], model.n_f8q[3], model.n_f8q[4],
           model.n_same_row, $sformatf("%0d two-half quads, %0d dep (model)", model.n_f8h2,
                                       model.n_dep));
  $display("%s: %0d dep issued, %0d of them two cycles after their predecessor; %0d %s %0d;%s",
           mode, n_dep_seen, n_dep_wait, n_b2b_check, "back-to-back checks, bubbles", n_bubble,
           $sformatf(" %0d groups issued ahead of an earlier segment's", n_f8_ilv));
  if (mode != "fp8_flush") begin
    require(n_issued > 0 && n_acc_tiles == gen.n_tiles, "every generated tile taken");
    require(n_mac == n_issued && n_acc == n_issued, "every group at the MAC and accumulator");
  end
  // Vision-inference: two consecutive groups of one segment always share a row (a group
  // closes early only at a quad whose row it holds, or full with all four rows), so the
  // needless-spacing check has no case there; Sensor-hub quads of different rows follow
  // each other without dependence
  if (SENSOR && mode != "fp8_rows")
    require(n_b2b_check >= 100, "100 issues checked for needless spacing");
  if (mode == "fp8_flush")
    require(n_flush >= 100 && n_dropped > 0, "flushes with groups in flight");
  if (mode == "fp8" || mode == "fp8_rows") begin
    require(n_dep_seen >= 20, "dep groups issued");
    if (!SENSOR) require(model.n_f8q[2] + model.n_f8q[3] >= 50 && model.n_same_row >= 20,
                         "groups of two and three quads, groups closed by a same-row quad");
  end
  if (mode == "fp8") require(model.n_marker > 0 && model.n_pois > 0, "markers and poison");
  if (mode == "fp8_dense") begin
    if (!SENSOR) require(model.n_f8q[4] >= 100, "four-quad groups");
    else require(model.n_f8h2 >= 100, "quads of two halves");
  end
endtask
