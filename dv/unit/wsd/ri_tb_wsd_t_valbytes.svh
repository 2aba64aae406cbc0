// t_valbytes: an INT4 image whose block row b has one value byte more than the sum of
// ceil(count/2) of its tiles (a pad byte after its values, later rows shifted). The
// decoder must deliver a prefix of the stream before that row's last tile, never that
// tile or a later one, and report once: FORMAT from the decoder, info {b, position of
// the row's last tile, VAL_BYTES}, addr the header address of that tile. A flush then
// leaves it idle.
task automatic t_valbytes();
  int unsigned     br;
  int unsigned     kc;
  int unsigned     ks;
  int unsigned     gsel;
  int unsigned     bad;
  int              pos;
  bit              allow[][];
  err_evt_t        x;
  longint unsigned t0;
  gsel = $urandom_range(0, 3);
  ks   = ks_of(1'b1, gsel);
  br   = $urandom_range(2, (CFG_NAME == "sensor") ? 12 : 40);
  kc   = $urandom_range(ks, 3 * ks + 2);
  jobs = new(ks, NE / 2);
  jobs.set_ranges(br, kc, 1'b0);
  allow = new[br];
  foreach (allow[b]) begin
    allow[b] = new[kc];
    foreach (allow[b][k]) allow[b][k] = 1'b1;
  end
  img = new(br, kc, 1'b1, gsel);
  img.gen(60, 0, allow);
  // The failing row: one with a tile, not the first (so earlier tiles are streamed).
  begin
    int unsigned cand[$];
    for (int unsigned b = 1; b < br; b++) begin
      if (img.rows[b].size() != 0) cand.push_back(b);
    end
    bad = (cand.size() != 0) ? cand[$urandom_range(0, cand.size() - 1)] : br;
  end
  if (bad == br) begin
    img.rows[1].push_back('{col: 0, pattern: 16'h0007, vals: '{1, -2, 3, 0, 0, 0, 0, 0, 0, 0,
                                                                0, 0, 0, 0, 0, 0}});
    bad = 1;
  end
  img.pad_row = bad;
  img.encode(4 * $urandom_range(0, 64));
  jobs.build(br, kc, 1, 1'b1, img.g_size(), 1'b1);
  expect_err = 1'b1;
  check_owed = 1'b0;  // records are not offered once the decoder halts
  load_spm(img);
  mdl = new();
  mdl.build(img, jobs);
  pos = mdl.find_last_of_row(img, jobs, bad);
  $display("valbytes: G=%0d ks=%0d br=%0d kc=%0d tiles=%0d bad row %0d, its last tile at stream position %0d",
           img.g_size(), ks, br, kc, img.tiles, bad, pos);
  layer <= mk_layer(img, ks);
  repeat (3) @(posedge clk);
  foreach (jobs.q[i]) jq.push_back(jobs.q[i]);
  t0 = cyc;
  while (err_seen.size() == 0 && cyc - t0 < STALL_LIMIT) @(posedge clk);
  repeat (200) @(posedge clk);
  if (err_seen.size() != 1) begin
    fail($sformatf("%0d error reports, expected 1", err_seen.size()));
  end else begin
    int unsigned last_k;
    x = err_seen[0];
    last_k = img.rows[bad].size() - 1;
    if (x.cls != ERR_FORMAT || x.src != SRC_WSD ||
        x.info != {16'(bad), 12'(last_k), 4'(FMT_VAL_BYTES)} ||
        x.addr != AXI_AW'(img.hdr_base + 4 * img.tidx[bad][last_k])) begin
      fail($sformatf("report cls=%0d src=%0d info=%h addr=%h, expected FORMAT info=%h addr=%h",
                     x.cls, x.src, x.info, x.addr, {16'(bad), 12'(last_k), 4'(FMT_VAL_BYTES)},
                     img.hdr_base + 4 * img.tidx[bad][last_k]));
    end
  end
  if (pos < 0 || n_tiles > pos) begin
    fail($sformatf("%0d tiles delivered, the failing tile is at position %0d", n_tiles, pos));
  end
  $display("valbytes: %0d tiles delivered before the halt", n_tiles);
  // Abort: the flush empties the decoder.
  jq.delete();
  flush <= 1'b1;
  @(posedge clk);
  flush <= 1'b0;
  repeat (50) @(posedge clk);
  if (!idle) fail("decoder not idle after the flush");
  if (tile_valid != '0 || wsc_valid) fail("output offered after the flush");
endtask
