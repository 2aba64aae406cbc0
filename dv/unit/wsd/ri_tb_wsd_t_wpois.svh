// t_wpois: tiles whose values come from clean and poisoned sub-words (weight stream
// decoder chapter, Tile fields; compute dataflow chapter, Poison: a value is poisoned
// when a byte of it came from a poisoned 64-bit sub-word, whatever the tile's other
// values). +CMDS commands, INT8 and INT4 images by turns, dense or random patterns, the
// image at a random 4-byte offset, one value sub-word in two (those wholly inside the
// value array, of alternating parity) poisoned, so a tile longer than a few bytes holds
// values of both kinds; random port and tile backpressure. Every tile's poison is checked
// value by value (checker above). Required: tiles with clean and poisoned values, as the
// model expects them, were checked.
task automatic t_wpois();
  int unsigned ncmd;
  int unsigned mix0;
  int unsigned mix_exp;
  if (!$value$plusargs("CMDS=%d", ncmd)) ncmd = 4;
  mix0    = n_tmix;
  mix_exp = 0;
  for (int unsigned c = 0; c < ncmd; c++) begin
    bit              int4;
    int unsigned     gsel;
    int unsigned     br;
    int unsigned     kc;
    int unsigned     ks;
    int unsigned     pat;
    int unsigned     np;
    bit              allow[][];
    longint unsigned cycles;
    int4 = c[0];
    gsel = $urandom_range(0, 3);
    ks   = ks_of(int4, gsel);
    br   = $urandom_range(1, (CFG_NAME == "sensor") ? 16 : 48);
    kc   = $urandom_range(1, 2 * ks + 1);
    pat  = $urandom_range(0, 1);
    jobs = new(ks, int4 ? NE / 2 : NE);
    jobs.set_ranges(br, kc, 1'b0);
    allow = new[br];
    foreach (allow[b]) begin
      allow[b] = new[kc];
      foreach (allow[b][k]) allow[b][k] = 1'b1;
    end
    img = new(br, kc, int4, gsel);
    img.gen(70, pat, allow);
    img.encode(4 * $urandom_range(0, 64));
    np = img.poison_alt(c[1]);
    jobs.build(br, kc, $urandom_range(1, 2), int4, img.g_size(), 1'b1);
    mdl = new();
    mdl.build(img, jobs);
    mix_exp += mdl.n_mix;
    $display("cmd %0d: %s G=%0d ks=%0d br=%0d kc=%0d tiles=%0d pat=%0d, %0d value sub-words %s",
             c, int4 ? "INT4" : "INT8", img.g_size(), ks, br, kc, img.tiles, pat, np,
             "poisoned");
    run_cmd(img, jobs, cycles);
    $display("cmd %0d: %0d cycles, %0d tiles with clean and poisoned values expected", c,
             cycles, mdl.n_mix);
    if (errors != 0) break;
  end
  if (mix_exp == 0) fail("no tile with clean and poisoned values in the stimulus");
  if (n_tmix - mix0 != mix_exp)
    fail($sformatf("%0d tiles with clean and poisoned values checked, %0d expected",
                   n_tmix - mix0, mix_exp));
endtask
