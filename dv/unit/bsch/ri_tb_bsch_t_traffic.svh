// t_traffic: random job streams in three feeding phases: random bundle sizes and gaps
// (some long, mid-segment: the decoder is late), full bundles every cycle (the tile and
// group queues fill, o_tile_ready backpressure) and a slow decoder (70 % empty cycles).
// The mode sets the tile patterns and segment shapes:
//   random   every pattern class mixed, then uniformly random patterns; random lengths
//   dense    0xFFFF tiles, random segment lengths, then every column present
//   single   one-bit tiles (many tiles per group, the open group waits for tiles)
//   absent   70 % of the segments empty and 30 % of the jobs without a tile (null tiles,
//            marker groups, runs of block rows with no tile in the K-slice)
//   winfull  mixed patterns against a hostile window: fills of 0 .. 3 cycles (one-cycle
//            drops of i_win_full), long stalls of both buffers, most releases late
task automatic t_traffic(input string mode);
  int unsigned njobs;
  njobs = (S > 8) ? 3000 : 2000;
  watchdog = 1500000;
  gen.empty_pct    = 15;
  gen.null_job_pct = 5;
  gen.max_entries  = 6;
  gen.pat_mode     = PM_MIXED;
  case (mode)
    "dense":  gen.pat_mode = PM_DENSE;
    "single": gen.pat_mode = PM_SINGLE;
    "absent": begin
      gen.pat_mode     = PM_MIXED;
      gen.empty_pct    = 70;
      gen.null_job_pct = 30;
      gen.max_entries  = 12;
    end
    "winfull": begin
      win.fill_min  = 0;
      win.fill_max  = 3;
      win.stall_pm  = 60;
      win.stall_min = 50;
      win.stall_max = 300;
      win.late_max  = 40;
      win.late_pct  = 70;
    end
    default: ;
  endcase
  if (mode == "single" || mode == "dense") njobs = njobs / 2;
  // phase 1: random bundles and gaps
  gap_pct = 20;
  long_gap_pm = 4;
  run_jobs(njobs);
  report({mode, " phase 1"});
  // phase 2: full bundles every cycle
  if (mode == "random") gen.pat_mode = PM_RANDOM;
  if (mode == "dense") gen.full_seg = 1'b1;
  max_bundle = 1'b1;
  run_jobs(njobs);
  report({mode, " phase 2"});
  // phase 3: slow decoder
  if (mode == "dense") gen.full_seg = 1'b0;
  max_bundle = 1'b0;
  gap_pct = 70;
  long_gap_pm = 20;
  run_jobs(njobs / 2);
  report(mode);
  require(n_issued > 0 && n_acc_tiles == gen.n_tiles, "every generated tile taken");
  require(n_mac == n_issued && n_acc == n_issued, "every group at the MAC and accumulator");
  // dense segments end on a group boundary when a group is 16 slots or fewer
  if (mode != "dense" || S > 16) require(model.n_part > 0, "groups closed by the segment end");
  require(n_offer_wait > 0, "o_tile_ready backpressure");
  require(n_barrier_hold > 0, "job_last barrier held");
  require(model.n_pois > 0, "poisoned slots");
  if (mode != "single") require(model.n_full > 0, "full groups");
  // dense tiles split only where a group is not a multiple of 16 slots
  if (mode != "single" && (mode != "dense" || S % 16 != 0))
    require(model.n_split > 0, "split tiles");
  if (mode != "dense" && mode != "single") require(model.n_marker > 0, "marker groups");
  if (mode == "winfull") require(win.n_late > 0 && n_barrier_block > 0,
                                 "late releases holding back a waiting group");
endtask
