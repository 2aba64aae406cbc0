// t_pre: preload of the next command's base table (i_pre_valid, i_pre_layer). +CMDS INT8
// commands of one pass each, their images encoded in disjoint regions of the scratchpad
// and all loaded before the first; random sparsity, one or two pixel groups. While
// command c runs (from a random cycle after its first job), the bench announces command
// c+1, as the command processor does, and withdraws the announcement when c+1's layer
// is applied. In one announcement of four (at random) the announced layer differs from
// c+1's in one image field (a decoy: the wrong pointer base, tile count, value bytes,
// column base or tile columns), which the decoder must not use. Checked: every tile of
// every command against the model (checker above), and the number of base-table loads
// started for a job (walker ld_start): one for the first command and one per decoy, so
// every other command's first job took the preloaded table.
task automatic t_pre();
  int unsigned     ncmd;
  int unsigned     region;
  int unsigned     n_decoy;
  int unsigned     n_ld;
  int unsigned     n_pre;
  ri_tb_wsd_img    ims[$];
  ri_tb_wsd_jobs   jbs[$];
  int unsigned     kss[$];
  if (!$value$plusargs("CMDS=%d", ncmd)) ncmd = 6;
  region  = (CFG_NAME == "sensor") ? 3072 : 65536;  // 10 regions in 32 KiB, 16 in 1 MiB
  n_decoy = 0;
  for (int unsigned c = 0; c < ncmd; c++) begin
    int unsigned   br;
    int unsigned   kc;
    int unsigned   ks;
    bit            allow[][];
    ri_tb_wsd_img  im;
    ri_tb_wsd_jobs jb;
    ks = ks_of(1'b0, 0);
    br = $urandom_range(1, (CFG_NAME == "sensor") ? 10 : 80);
    kc = $urandom_range(1, (CFG_NAME == "sensor") ? 8 : 3 * ks + 2);
    jb = new(ks, NE);
    jb.set_ranges(br, kc, 1'b0);
    allow = new[br];
    foreach (allow[b]) begin
      allow[b] = new[kc];
      foreach (allow[b][k]) allow[b][k] = 1'b1;
    end
    im = new(br, kc, 1'b0, 0);
    im.gen($urandom_range(0, 3) == 0 ? 100 : $urandom_range(5, 90), $urandom_range(0, 2), allow);
    im.encode(c * region + 4 * $urandom_range(0, 64));
    jb.build(br, kc, $urandom_range(1, 2), 1'b0, im.g_size(), 1'b0);
    ims.push_back(im);
    jbs.push_back(jb);
    kss.push_back(ks);
  end
  spm.delete();
  spm_pois.delete();
  foreach (ims[c]) foreach (ims[c].mem[a]) spm[a] = ims[c].mem[a];
  n_ld  = 0;
  n_pre = 0;
  fork
    begin : count
      forever begin
        @(posedge clk);
        if (u_dut.u_walker.ld_start) n_ld++;
        if (u_dut.u_walker.pre_start) n_pre++;
      end
    end
  join_none
  for (int unsigned c = 0; c < ncmd; c++) begin
    longint unsigned t0;
    longint unsigned t_ft;  // first tile of the command (measured only)
    int unsigned     tiles0;
    int unsigned     t_ann;
    bit              decoy;
    layer_t          nl;
    mdl = new();
    mdl.build(ims[c], jbs[c]);
    layer     <= mk_layer(ims[c], kss[c]);
    pre_valid <= 1'b0;
    repeat (3) @(posedge clk);
    t0 = cyc;
    last_tile_cyc = cyc;
    foreach (jbs[c].q[i]) jq.push_back(jbs[c].q[i]);
    t_ann = $urandom_range(2, 40);
    tiles0 = n_tiles;
    t_ft = 0;
    decoy = 1'b0;
    if (c + 1 < ncmd) begin
      nl    = mk_layer(ims[c+1], kss[c+1]);
      decoy = ($urandom_range(0, 3) == 0);
      if (decoy) begin
        case ($urandom_range(0, 4))
          0: nl.wt_ptr_base = nl.wt_ptr_base + SPM_AW'(4);
          1: nl.wt_tiles = nl.wt_tiles + 20'd1;
          2: nl.wt_val_bytes = nl.wt_val_bytes + 20'd1;
          3: nl.wt_col_base = nl.wt_col_base + SPM_AW'(2);
          default: nl.kc_total = nl.kc_total + 16'd1;
        endcase
        n_decoy++;
      end
    end
    while (1) begin
      @(posedge clk);
      if (t_ft == 0 && n_tiles != tiles0) t_ft = cyc;
      if (c + 1 < ncmd && cyc - t0 == t_ann) begin
        pre_layer <= nl;
        pre_valid <= 1'b1;
      end
      if (mdl.tq.size() == 0 && jq.size() == 0 && !job_valid && idle && cyc - t0 > t_ann) break;
      if (cyc - last_tile_cyc > STALL_LIMIT) begin
        fail($sformatf("stall: command %0d, %0d tiles expected, jobs left %0d, idle %0d", c,
                       mdl.tq.size(), jq.size(), idle));
        break;
      end
    end
    $display("pre: command %0d (br %0d, %0d tiles) done in %0d cycles, first tile at %0d%s",
             c, ims[c].br, ims[c].tiles, last_tile_cyc - t0, (t_ft != 0) ? t_ft - t0 : 0,
             decoy ? ", next announced with a decoy" : "");
    if (errors != 0) break;
  end
  pre_valid <= 1'b0;
  disable count;
  $display("pre: %0d commands, %0d decoys, %0d loads for jobs, %0d preloads", ncmd, n_decoy,
           n_ld, n_pre);
  if (errors == 0 && n_ld != 1 + n_decoy) begin
    fail($sformatf("%0d base-table loads for jobs, expected %0d (the first command and %0d %s",
                   n_ld, 1 + n_decoy, n_decoy, "decoys): a preloaded table was not used"));
  end
  if (errors == 0 && n_pre < ncmd - 1) fail($sformatf("%0d preloads for %0d commands", n_pre,
                                                      ncmd));
endtask
