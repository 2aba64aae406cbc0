// t_stream: +CMDS commands back to back, each a random image (INT8, or INT4 with +INT4=1,
// either with +INT4=2), random group size (+GSEL, default random), jobs with gend
// (+GEND=1, default) or without (+GEND=0), random sparsity and pattern class, one or two
// pixel groups, entry ranges per K-slice with +RANGED=1; an INT4 command has INT8 or (one
// in three) BF16 activations (W4A16: K-slice min(G/4, WIN_CH/8)); +VPOIS and +SCPOIS poison that
// percentage of value sub-words and scale records. Every tile and record is checked
// (checker above); with +SCPOIS the test also requires poisoned records to have been seen,
// and with INT4 and gend, null group-end tiles.
task automatic t_stream();
  int unsigned ncmd;
  int unsigned int4_sel;
  int unsigned gend_en;
  int unsigned gsel_arg;
  int unsigned ranged;
  int unsigned vpois;
  int unsigned scpois;
  int unsigned pass8;
  int unsigned max_br;
  int unsigned need_gnull;
  int unsigned n_int4;
  if (!$value$plusargs("CMDS=%d", ncmd)) ncmd = 4;
  if (!$value$plusargs("INT4=%d", int4_sel)) int4_sel = 2;
  if (!$value$plusargs("GEND=%d", gend_en)) gend_en = 1;
  if (!$value$plusargs("GSEL=%d", gsel_arg)) gsel_arg = 99;
  if (!$value$plusargs("RANGED=%d", ranged)) ranged = 0;
  if (!$value$plusargs("VPOIS=%d", vpois)) vpois = 0;
  if (!$value$plusargs("SCPOIS=%d", scpois)) scpois = 0;
  pass8      = NE;
  max_br     = (CFG_NAME == "sensor") ? 24 : 80;
  need_gnull = 0;
  n_int4     = 0;
  for (int unsigned c = 0; c < ncmd; c++) begin
    bit              int4;
    bit              bf16;
    int unsigned     gsel;
    int unsigned     br;
    int unsigned     kc;
    int unsigned     ks;
    int unsigned     pass_e;
    int unsigned     dens;
    int unsigned     pat;
    bit              allow[][];
    longint unsigned cycles;
    int4   = (int4_sel == 2) ? 1'($urandom_range(0, 1)) : 1'(int4_sel);
    gsel   = (gsel_arg > 3) ? $urandom_range(0, 3) : gsel_arg;
    bf16   = int4 && ($urandom_range(0, 2) == 0);
    ks     = ks_of(int4, gsel, bf16);
    pass_e = int4 ? pass8 / 2 : pass8;
    br     = $urandom_range(1, max_br);
    kc     = $urandom_range(1, 3 * ks + 2);
    dens   = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(5, 90);
    pat    = $urandom_range(0, 2);
    jobs   = new(ks, pass_e);
    jobs.set_ranges(br, kc, ranged != 0);
    allow = new[br];
    foreach (allow[b]) begin
      allow[b] = new[kc];
      foreach (allow[b][k]) allow[b][k] = jobs.allowed(b, k);
    end
    img = new(br, kc, int4, gsel);
    img.gen(dens, pat, allow);
    img.encode(4 * $urandom_range(0, 64));
    if (vpois != 0) img.poison_values(vpois);
    if (int4 && scpois != 0) void'(img.poison_scales(scpois));
    jobs.build(br, kc, $urandom_range(1, 2), int4, img.g_size(), gend_en != 0);
    $display("cmd %0d: %s G=%0d ks=%0d br=%0d kc=%0d tiles=%0d dens=%0d pat=%0d jobs=%0d gend=%0d",
             c, int4 ? (bf16 ? "W4A16" : "W4A8") : "INT8", img.g_size(), ks, br, kc, img.tiles,
             dens, pat, jobs.q.size(), gend_en);
    if (int4) n_int4++;
    run_cmd(img, jobs, cycles, bf16);
    $display("cmd %0d: %0d cycles", c, cycles);
    if (errors != 0) break;
  end
  if (scpois != 0 && n_int4 != 0 && gend_en != 0 && n_rpois == 0) begin
    fail("no poisoned scale record was checked");
  end
  if (int4_sel == 1 && gend_en != 0 && n_recs == 0) fail("no scale record was checked");
  if (int4_sel == 1 && gend_en == 0 && n_recs != 0) fail("records without gend jobs");
endtask
