// ri_ref_model: transaction-level reference model. It owns a copy of external memory and
// a scratchpad image; doorbell() executes every descriptor from the consumer index up to
// the new producer index, in order, as the command processor must: DMA copies, compute
// layers (loop nest, slot grouping, INT32 accumulation, requantization) and completion
// records. Outputs: exp_wr (every external byte the block must write, with the command
// that writes it), exp_cpl (completion records in ring order) and the interrupt
// expectation. Bytes of a record's cycles field are "don't care" (checked non-zero only).
// The model also checks the test itself: reading a scratchpad lane that no command wrote
// is an environment error (the RAMs start random, so such a read is not predictable).
class ri_ref_model;
  cfg_t          cfg;
  ri_sparse_mem  ext;
  ri_err_map     errs;
  byte unsigned  spm[];
  bit            spm_pois[];
  bit            spm_def[];
  // registers
  longint        ring_base;
  longint        cpl_base;
  int            ring_log2;
  int            cons;
  bit            stop_on_err;
  bit            stopped;
  // expected results
  bit [7:0]      exp_wr[longint unsigned];
  int            exp_wr_cmd[longint unsigned];
  bit            exp_wr_pois[longint unsigned];
  bit            exp_dontcare[longint unsigned];
  ri_exp_cpl_s   exp_cpl[$];
  int            n_cmds;
  int            n_irq_done;       // records written with irq_en
  int            n_cmd_err;        // records with status ABORTED
  // cross-check dump
  int            fd_dump;
  longint        dump_max_macs = 200000;
  int            n_dumped;
  // statistics of the last compute command (coverage)
  int            st_groups;
  int            st_split;
  int            st_marker_jobs;
  int            st_tiles;
  int            st_nnz;
  int            st_empty_brows;
  longint        last_nz_macs;
  ri_layer       last_layer;

  function new(cfg_t c, ri_sparse_mem init_ext, ri_err_map e);
    cfg = c;
    ext = init_ext.copy();
    errs = e;
    spm = new[c.SPM_BYTES];
    spm_pois = new[c.SPM_BYTES];
    spm_def = new[c.SPM_BYTES];
    foreach (spm_def[i]) begin
      spm_def[i] = 0;
      spm_pois[i] = 0;
      spm[i] = 0;
    end
  endfunction

  // A scratchpad reset does not clear the RAMs: after a block reset everything the
  // previous commands wrote is unknown.
  function void block_reset(ri_sparse_mem cur_ext);
    ext = cur_ext.copy();
    foreach (spm_def[i]) spm_def[i] = 0;
    cons = 0;
    stopped = 0;
    exp_wr.delete();
    exp_wr_cmd.delete();
    exp_wr_pois.delete();
    exp_dontcare.delete();
    exp_cpl.delete();
    n_irq_done = 0;
    n_cmd_err = 0;
  endfunction

  function void set_ring(longint rb, int log2, longint cb);
    ring_base = rb;
    ring_log2 = log2;
    cpl_base = cb;
  endfunction

  // Executes descriptors cons .. prod-1 (16-bit indices).
  function void doorbell(int prod);
    while (!stopped && cons != (prod & 16'hFFFF)) begin
      exec(cons);
      cons = (cons + 1) & 16'hFFFF;
    end
  endfunction

  // ---------------------------------------------------------------- helpers
  function void spm_check_lane(longint a, string what);
    longint l = a & ~longint'(7);
    for (int i = 0; i < 8; i++) begin
      if (l + i >= cfg.SPM_BYTES) return;
      if (!spm_def[l + i]) begin
        ri_log::error($sformatf("test reads undefined scratchpad lane %05h (%s)", l, what));
        spm_def[l + i] = 1;  // report each lane once
      end
    end
  endfunction

  function void spm_check_range(longint a, longint n, string what);
    for (longint l = a & ~longint'(7); l < a + n; l += 8) spm_check_lane(l, what);
  endfunction

  function void put_ext(longint unsigned a, bit [7:0] v, bit p, int cmd);
    exp_wr[a] = v;
    exp_wr_cmd[a] = cmd;
    exp_wr_pois[a] = p;
    ext.wr(a, v, p);
  endfunction

  // ---------------------------------------------------------------- one descriptor
  function void exec(int idx);
    longint da = ring_base + 64 * (idx & ((1 << ring_log2) - 1));
    bit [DESC_BITS-1:0] d;
    bit dpois = 0;
    bit [1:0] dresp = 0;
    ri_exp_cpl_s c;
    cpl_rec_t r;
    int cmd = n_cmds++;
    for (int i = 0; i < DESC_BYTES; i++) begin
      d[8*i +: 8] = ext.rd(da + i);
      dpois |= ext.rd_pois(da + i) | errs.rd_poison(da + i);
    end
    if (errs.rd_resp(da, DESC_BYTES) != 0) dresp = 1;
    r = '0;
    r.tag = d[31:16];
    r.desc_index = 16'(idx);
    c.check_detail = 1;
    c.check_class = 1;
    c.irq_en = d[8];
    if (dresp || dpois) begin
      // a descriptor that cannot be read: its record carries the read error
      r.status = CPL_ABORTED;
      r.err_class = dresp ? ERR_RD_BUS : ERR_RPOISON;
      r.tag = 0;
      c.irq_en = 0;
      c.check_detail = 0;
    end else begin
      case (d[7:0])
        OP_DMA:     exec_dma(d, cmd, r, c);
        OP_COMPUTE: exec_compute(d, cmd, r, c);
        default: begin
          r.status = CPL_ABORTED;
          r.err_class = ERR_DESC;
          c.check_detail = 0;
        end
      endcase
    end
    c.rec = r;
    c.cmd = cmd;
    exp_cpl.push_back(c);
    // the record itself
    begin
      longint ca = cpl_base + 32 * (idx & ((1 << ring_log2) - 1));
      bit [CPL_BITS-1:0] rb = r;
      for (int i = 0; i < CPL_BYTES; i++) begin
        put_ext(ca + i, rb[8*i +: 8], 0, cmd);
        // cycles, and detail fields the model does not predict, are judged by the
        // scoreboard's record check instead
        if (i >= 20 && i < 24) exp_dontcare[ca + i] = 1;
        if (!c.check_detail && i >= 4 && i < 15) exp_dontcare[ca + i] = 1;
        if (!c.check_class && i == 3) exp_dontcare[ca + i] = 1;
      end
    end
    if (c.irq_en) n_irq_done++;
    if (r.status == CPL_ABORTED) begin
      n_cmd_err++;
      if (stop_on_err) stopped = 1;
    end
  endfunction

  // ---------------------------------------------------------------- DMA
  function void exec_dma(bit [DESC_BITS-1:0] d, int cmd, inout cpl_rec_t r,
                         inout ri_exp_cpl_s c);
    ri_dma_op op = new();
    bit lane_p[longint unsigned];
    int first_rd_err = ERR_NONE;
    op.from_bits(d);
    if (!op.check(d, cfg.SPM_BYTES)) begin
      r.status = CPL_ABORTED;
      r.err_class = ERR_DESC;
      c.check_detail = 0;
      return;
    end
    for (int pl = 0; pl < op.planes; pl++) begin
      for (int rw = 0; rw < op.rows; rw++) begin
        longint e0 = op.ext_addr + pl * op.ext_plane_stride + rw * op.ext_row_stride;
        longint s0 = op.spm_addr + pl * op.spm_plane_stride + rw * op.spm_row_stride;
        e0 &= 40'hFF_FFFF_FFFF;
        if (op.dir == 0) begin
          for (int b = 0; b < op.row_bytes; b++) begin
            longint unsigned e = e0 + b;
            // an error response poisons the whole beat it arrives on
            bit be = errs.rd_resp(e & ~longint'(cfg.WORD_BITS / 8 - 1), cfg.WORD_BITS / 8) != 0;
            bit p = ext.rd_pois(e) | errs.rd_poison(e) | be;
            if (first_rd_err == ERR_NONE && be) first_rd_err = ERR_RD_BUS;
            if (first_rd_err == ERR_NONE && p) first_rd_err = ERR_RPOISON;
            spm[s0 + b] = ext.rd(e);
            spm_pois[s0 + b] = p;
            spm_def[s0 + b] = 1;
            if (p) lane_p[(s0 + b) >> 3] = 1;
          end
        end else begin
          spm_check_range(s0, op.row_bytes, "DMA store");
          for (int b = 0; b < op.row_bytes; b++) begin
            longint unsigned e = e0 + b;
            bit p = spm_lane_pois(s0 + b);
            put_ext(e, spm[s0 + b], p, cmd);
            if (p) lane_p[e >> 3] = 1;
          end
        end
      end
    end
    // a scratchpad lane holds one poison bit: a poisoned byte poisons its whole lane
    if (op.dir == 0) foreach (lane_p[l]) for (int i = 0; i < 8; i++) spm_pois[8 * l + i] = 1;
    r.poison_count = lane_p.num();
    if (lane_p.num() != 0) begin
      r.status = CPL_POISONED;
      r.err_class = (op.dir == 0) ? first_rd_err : ERR_NONE;
      c.check_detail = 0;
      // a store of stored poison reports no new error: its class is not specified
      c.check_class = (op.dir == 0);
    end
  endfunction

  // Poison of the scratchpad lane holding byte a (one poison bit per 64-bit sub-word).
  function bit spm_lane_pois(longint a);
    longint l = a & ~longint'(7);
    for (int i = 0; i < 8; i++) if (spm_pois[l + i]) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------- compute
  // Input element k of output pixel (oy, ox) for the im2col window: padding positions
  // read pad_value; returns the scratchpad address in a (-1 for padding).
  function void x_elem(ri_layer l, int oy, int ox, int k, output byte v, output bit p,
                       output longint a);
    int tap = k / l.cp();
    int ci = k % l.cp();
    int ky = tap / l.kw;
    int kx = tap % l.kw;
    int iy = oy * l.stride - l.pad_top + ky * l.dil;
    int ix = ox * l.stride - l.pad_left + kx * l.dil;
    if (iy < 0 || ix < 0 || iy >= l.in_h || ix >= l.in_w) begin
      v = byte'(l.pad_value[7:0]);
      p = 0;
      a = -1;
      return;
    end
    a = l.in_base + longint'(iy) * l.in_row_pitch + longint'(ix) * l.in_pix_pitch + ci;
    v = byte'(spm[a]);
    p = spm_lane_pois(a);
  endfunction

  function void exec_compute(bit [DESC_BITS-1:0] d, int cmd, inout cpl_rec_t r,
                             inout ri_exp_cpl_s c);
    ri_layer l = new();
    ri_tile_s tiles[$];
    ri_fmt_err_s ferr;
    int br;
    int kc;
    int ks = cfg.WIN_CH / 4;
    int nl = cfg.NUM_LANES;
    int np;
    int npg;
    int nslice;
    int acc[];
    bit accp[];
    bit lane_p[longint unsigned];
    longint nnz = 0;
    l.from_bits(d);
    last_layer = l;
    if (!l.check(d)) begin
      r.status = CPL_ABORTED;
      r.err_class = ERR_DESC;
      c.check_detail = 0;
      return;
    end
    br = l.br();
    kc = l.kc();
    np = l.pixels();
    npg = (np + nl - 1) / nl;
    nslice = (kc + ks - 1) / ks;
    // weight image: pointers, headers and column indices must be defined scratchpad
    spm_check_range(l.wt_base, ri_bbcsr::val_off(br, l.wt_tiles) + l.wt_val_bytes,
                    "weight image");
    spm_check_range(l.param_base, 16 * l.out_c, "parameters");
    ri_bbcsr::decode(spm, spm_pois, l.wt_base, br, kc, l.wt_tiles, l.wt_val_bytes,
                     tiles, ferr);
    if (ferr.fail) begin
      r.status = CPL_ABORTED;
      r.err_class = ERR_FORMAT;
      r.err_info = {16'(ferr.brow), 12'(ferr.tpos), 4'(ferr.check)};
      r.err_addr_lo = ferr.addr[31:0];
      c.check_detail = 1;
      // outputs of an aborted layer are not defined
      mark_out_dontcare(l, cmd);
      return;
    end
    foreach (tiles[i]) nnz += tiles[i].count;
    st_tiles = tiles.size();
    st_nnz = int'(nnz);
    st_groups = 0;
    st_split = 0;
    st_marker_jobs = 0;
    st_empty_brows = 0;
    for (int b = 0; b < br; b++) begin
      bit any = 0;
      foreach (tiles[i]) if (tiles[i].brow == b) any = 1;
      if (!any) st_empty_brows++;
    end
    // input lanes read by the window must be defined
    for (int oy = 0; oy < l.out_h; oy++)
      for (int ox = 0; ox < l.out_w; ox++)
        for (int tap = 0; tap < l.kh * l.kw; tap++) begin
          byte v;
          bit p;
          longint a;
          x_elem(l, oy, ox, tap * l.cp(), v, p, a);
          if (a >= 0) spm_check_range(a, l.cp(), "activations");
        end
    acc = new[l.out_c * np];
    accp = new[l.out_c * np];
    foreach (acc[i]) begin
      acc[i] = 0;
      accp[i] = 0;
    end
    // loop nest: pixel groups x K-slices x block rows, slot groups in stream order
    for (int g = 0; g < npg; g++) begin
      int p0 = g * nl;
      int pn = (np - p0 < nl) ? np - p0 : nl;
      for (int s = 0; s < nslice; s++) begin
        int kc0 = s * ks;
        bit job_has_group = 0;
        byte xv[][];
        bit xp[][];
        xv = new[pn];
        xp = new[pn];
        for (int q = 0; q < pn; q++) begin
          int oy = (p0 + q) / l.out_w;
          int ox = (p0 + q) % l.out_w;
          xv[q] = new[cfg.WIN_CH];
          xp[q] = new[cfg.WIN_CH];
          for (int j = 0; j < cfg.WIN_CH; j++) begin
            longint a;
            if (4 * kc0 + j < l.kdim()) x_elem(l, oy, ox, 4 * kc0 + j, xv[q][j], xp[q][j], a);
            else begin
              xv[q][j] = 0;
              xp[q][j] = 0;
            end
          end
        end
        for (int b = 0; b < br; b++) begin
          ri_tile_s seg[$];
          ri_slot_s grp[$][$];
          int nsplit;
          ri_slot_groups::segment(tiles, b, kc0, ks, seg);
          if (seg.size() == 0) continue;
          ri_slot_groups::groups(seg, cfg.NUM_SLOTS, kc0, grp, nsplit);
          if (g == 0) begin
            st_groups += grp.size();
            st_split += nsplit;
          end
          job_has_group = 1;
          foreach (grp[gi]) begin
            foreach (grp[gi][si]) begin
              ri_slot_s sl = grp[gi][si];
              int m = 4 * b + sl.row;
              bit wp = sl.pois;
              if (m >= l.out_c) continue;  // rows beyond M hold zero weights only
              for (int q = 0; q < pn; q++) begin
                acc[m * np + p0 + q] += int'(sl.val) * int'(xv[q][sl.wcol]);
                if (wp || xp[q][sl.wcol]) accp[m * np + p0 + q] = 1;
              end
            end
          end
        end
        if (!job_has_group && g == 0) st_marker_jobs++;
      end
    end
    last_nz_macs = longint'(npg) * nnz * nl;
    r.nz_macs_lo = last_nz_macs[31:0];
    r.nz_macs_hi = last_nz_macs[63:32];
    if (fd_dump != 0 && longint'(np) * l.out_c * l.kdim() <= dump_max_macs)
      dump(l, tiles, acc);
    // post-processing and output writes
    for (int m = 0; m < l.out_c; m++) begin
      longint pa = l.param_base + 16 * m;
      int bias = ri_bbcsr::rd32(spm, pa);
      int mult = ri_bbcsr::rd32(spm, pa + 4);
      int shift = spm[pa + 8] & 8'h3F;
      byte zp = byte'(spm[pa + 9]);
      byte clo = byte'(spm[pa + 10]);
      byte chi = byte'(spm[pa + 11]);
      bit pp = 0;
      for (int i = 0; i < 16; i++) pp |= spm_pois[pa + i];
      for (int p = 0; p < np; p++) begin
        int oy = p / l.out_w;
        int ox = p % l.out_w;
        longint oa = l.out_base + longint'(oy) * l.out_row_pitch +
                     longint'(ox) * l.out_pix_pitch + m;
        byte y = requant(acc[m * np + p], bias, mult, shift, zp, clo, chi, l.act);
        bit yp = accp[m * np + p] | pp;
        spm[oa] = y;
        spm_pois[oa] = yp;
        spm_def[oa] = 1;
        if (yp) lane_p[oa >> 3] = 1;
      end
    end
    r.poison_count = lane_p.num();
    if (lane_p.num() != 0) begin
      r.status = CPL_POISONED;
      c.check_detail = 0;
    end
  endfunction

  function void mark_out_dontcare(ri_layer l, int cmd);
    for (int p = 0; p < l.pixels(); p++) begin
      int oy = p / l.out_w;
      int ox = p % l.out_w;
      for (int m = 0; m < l.out_c; m++) begin
        longint oa = l.out_base + longint'(oy) * l.out_row_pitch +
                     longint'(ox) * l.out_pix_pitch + m;
        if (oa < cfg.SPM_BYTES) spm_def[oa] = 0;
      end
    end
  endfunction

  // Requantization of the numerics chapter (INT8 output).
  static function byte requant(int acc, int bias, int mult, int shift, byte zp, byte clo,
                               byte chi, int act);
    int a = acc + bias;
    logic signed [71:0] t;
    logic signed [71:0] rr;
    logic signed [71:0] y;
    byte yo;
    t = 72'(signed'(a)) * 72'(signed'(mult));
    if (shift == 0) rr = t;
    else rr = (t + (72'sd1 <<< (shift - 1))) >>> shift;
    y = rr + 72'(signed'(zp));
    if (y > 127) y = 127;
    if (y < -128) y = -128;
    yo = byte'(y[7:0]);
    case (act)
      ACT_RELU: if (yo < zp) yo = zp;
      ACT_CLIP: begin
        if (yo < clo) yo = clo;
        if (yo > chi) yo = chi;
      end
      default: ;
    endcase
    return yo;
  endfunction

  // Dumps one layer for the onnxruntime cross-check: the raw input tensor (HWC, Cp
  // channels), the weight matrix decoded densely from the tiles, and the accumulators.
  function void dump(ri_layer l, const ref ri_tile_s tiles[$], const ref int acc[]);
    int kd = l.kdim();
    byte wd[];
    int np = l.pixels();
    int cpn = l.cp();
    byte pv = byte'(l.pad_value[7:0]);
    wd = new[l.out_c * kd];
    foreach (wd[i]) wd[i] = 0;
    foreach (tiles[t]) begin
      int vi = 0;
      for (int e = 0; e < 16; e++) begin
        if (tiles[t].pattern & (1 << (15 - e))) begin
          int m = 4 * tiles[t].brow + e / 4;
          int k = 4 * tiles[t].col + e % 4;
          if (m < l.out_c && k < kd) wd[m * kd + k] = tiles[t].vals[vi];
          vi++;
        end
      end
    end
    $fdisplay(fd_dump, "LAYER %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
              n_dumped, l.mode, l.kh, l.kw, l.stride, l.dil, l.pad_top, l.pad_left,
              pv, l.in_h, l.in_w, l.in_c, cpn, l.out_h, l.out_w, l.out_c);
    $fwrite(fd_dump, "X");
    for (int y = 0; y < l.in_h; y++)
      for (int x = 0; x < l.in_w; x++)
        for (int ci = 0; ci < cpn; ci++) begin
          longint xa = l.in_base + longint'(y) * l.in_row_pitch + longint'(x) * l.in_pix_pitch + ci;
          byte xv = byte'(spm[xa]);
          $fwrite(fd_dump, " %0d", xv);
        end
    $fwrite(fd_dump, "\nW");
    foreach (wd[i]) $fwrite(fd_dump, " %0d", wd[i]);
    $fwrite(fd_dump, "\nACC");
    for (int m = 0; m < l.out_c; m++)
      for (int p = 0; p < np; p++) $fwrite(fd_dump, " %0d", acc[m * np + p]);
    $fwrite(fd_dump, "\n");
    n_dumped++;
  endfunction
endclass
