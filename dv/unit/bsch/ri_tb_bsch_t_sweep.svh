// t_sweep: every one of the 2^16 patterns through the priority encoders: the 65535
// non-zero patterns in a random order as the tiles of random segments, pattern 0 as the
// null tile of jobs whose last segment is empty (one such job first, others at random).
// Every slot's weight, row tag and window column is checked against the model.
task automatic t_sweep();
  int unsigned j;
  logic [15:0] p;
  watchdog = (S > 8) ? 400000 : 1500000;
  for (int unsigned i = 1; i < 65536; i++) gen.src.push_back(16'(i));
  for (int unsigned i = gen.src.size() - 1; i > 0; i--) begin
    j = $urandom_range(0, i);
    p = gen.src[i];
    gen.src[i] = gen.src[j];
    gen.src[j] = p;
  end
  gen.use_src      = 1'b1;
  gen.null_pending = 1'b1;
  gen.empty_pct    = 10;
  gen.max_entries  = 8;
  gap_pct          = 10;
  long_gap_pm      = 1;
  win.fill_max     = 20;
  run_jobs(32'hFFFF_FFFF);
  report("sweep");
  require(gen.src.size() == 0, "all 65535 non-zero patterns generated");
  require(n_acc_tiles == gen.n_tiles && gen.n_tiles >= 65535 + gen.n_null,
          "every pattern taken by the scheduler");
  require(gen.n_null > 0 && model.n_marker == gen.n_null, "pattern 0 (null tiles)");
  require(n_issued == model.next_id, "every group issued");
endtask
