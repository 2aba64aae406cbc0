// ri_ref_model: transaction-level reference model. It owns a copy of external memory and a
// scratchpad image; doorbell() executes every descriptor from the consumer index up to the new
// producer index, in order, as the command processor must: DMA copies, compute layers (loop nest,
// slot grouping, INT32 accumulation, requantization), band streaming of compute layers with ext_io
// (band loads, band computes and band stores through the scratchpad buffers) and completion
// records. Outputs: exp_wr (every external byte the block must write, with the command that writes
// it), exp_cpl (completion records in ring order) and the interrupt expectation. Bytes of a
// record's cycles field are "don't care" (checked non-zero only). The model also checks the test
// itself: reading a scratchpad lane that no command wrote is an environment error (the RAMs start
// random, so such a read is not predictable), and so is a command with wait_prev = 0 that reads a
// scratchpad lane an earlier command of its overlap chain writes (formats chapter, Command
// overlap: the model runs commands strictly in order, the block may not, so such stimulus has no
// defined result).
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
  int            st_bf_adj;        // BF16: consecutive groups of a segment sharing a row
  int            st_bf_pairs;      // BF16: groups of two quads
  bit            st_seg_hits[int]; // activation-table segments used by the last command
  bit            st_bclass[int];   // BF16 operand classes read (ri_fp::bclass)
  int            st_nan_out;       // BF16 outputs that are NaN
  int            st_inf_out;       // BF16 outputs that are infinite
  int            st_bands;         // bands of the last compute command (1 resident)
  int            st_halo;          // its halo rows (band streaming)
  longint        last_nz_macs;
  ri_layer       last_layer;
  longint        cur_desc_addr;    // external address of the executing descriptor
  // poison_count of compute and pool commands: poisoned lanes of the post-processor's
  // writes (post_writes), or with 0 the distinct poisoned lanes written
  bit            pc_per_write = 1;
  // Command overlap (formats chapter): a resident compute command with wait_prev = 0 that
  // follows a resident compute command may run while the earlier one drains. ovl_lanes
  // holds the scratchpad lanes written by the commands such a command may overlap (the
  // chain of resident compute commands back to the last one that waited); ovl_prev says
  // whether the previous command was a resident compute command.
  bit            ovl_lanes[longint];
  bit            ovl_prev;
  int            n_ovl_err;        // commands flagged (stimulus errors)
  bit            ovl_report = 1;   // flag as an error (0: count only, for the model's self-test)
  // slot groups issued by each compute command (model index), over every pixel group
  int            cmd_groups[int];
  int            cur_groups;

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
    ovl_lanes.delete();
    ovl_prev = 0;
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

  // ---------------------------------------------------------------- command overlap
  bit ovl_keep;  // the command being executed continues the overlap chain

  // Lanes [a0, a1) rounded out to whole 64-bit lanes (a partial lane write changes the
  // lane's poison, so a lane is the unit of a dependency).
  function void ovl_add(longint a0, longint a1);
    for (longint ln = a0 >> 3; ln <= (a1 - 1) >> 3; ln++) ovl_lanes[ln] = 1;
  endfunction

  function longint ovl_hit(longint a0, longint a1);
    for (longint ln = a0 >> 3; ln <= (a1 - 1) >> 3; ln++) if (ovl_lanes.exists(ln)) return 8 * ln;
    return -1;
  endfunction

  // Scratchpad lanes the resident compute command l reads: input rows, weight image,
  // parameter records (and table), residual rows. Returns the first lane in the chain's
  // written set, or -1.
  function longint ovl_reads(ri_layer l, output string what);
    longint a;
    for (int y = 0; y < l.in_h; y++) begin
      longint r0 = l.in_base + longint'(y) * l.in_row_pitch;
      a = ovl_hit(r0, r0 + longint'(l.in_w - 1) * l.in_pix_pitch + l.cp() * l.ein());
      if (a >= 0) begin
        what = "input";
        return a;
      end
    end
    what = "weight image";
    a = ovl_hit(l.wt_base, l.wt_base + ri_bbcsr::val_off(l.br(), l.wt_tiles) + l.wt_val_bytes);
    if (a >= 0) return a;
    what = "parameters";
    a = ovl_hit(l.param_base, l.param_base + 16 * l.out_c + ((l.act == ACT_PWL) ? 512 : 0));
    if (a >= 0) return a;
    what = "residual";
    if (l.residual_en)
      for (int y = 0; y < l.out_h; y++) begin
        longint r0 = l.res_base + longint'(y) * l.out_row_pitch;
        a = ovl_hit(r0, r0 + longint'(l.out_w - 1) * l.out_pix_pitch + l.out_c * l.eout());
        if (a >= 0) return a;
      end
    return -1;
  endfunction

  // Called for an accepted resident compute command before it runs: flags stimulus that
  // clears wait_prev on a command depending on its overlap chain, then adds the command's
  // output lanes to the chain.
  function void ovl_step(ri_layer l, int cmd);
    if (l.ext_io) return;
    if (!(ovl_prev && !l.wait_prev)) ovl_lanes.delete();
    else begin
      string what;
      longint a = ovl_reads(l, what);
      if (a >= 0) begin
        string msg = $sformatf({"stimulus error: command %0d (tag %04h) has wait_prev = 0 ",
                                "but reads %s lane %05h that an earlier command it may ",
                                "overlap writes"}, cmd, l.tag, what, a);
        n_ovl_err++;
        if (ovl_report) ri_log::error(msg);
        else ri_log::info(msg);
      end
    end
    for (int y = 0; y < l.out_h; y++) begin
      longint r0 = l.out_base + longint'(y) * l.out_row_pitch;
      ovl_add(r0, r0 + longint'(l.out_w - 1) * l.out_pix_pitch + l.out_c * l.eout());
    end
    ovl_prev = 1;
    ovl_keep = 1;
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
    cur_desc_addr = da;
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
    // every command but an accepted resident compute command ends an overlap chain
    // (exec_compute keeps it going)
    ovl_keep = 0;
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
        OP_POOL:    exec_pool(d, cmd, r, c);
        default: begin
          r.status = CPL_ABORTED;
          r.err_class = ERR_DESC;
          c.check_detail = 0;
        end
      endcase
    end
    if (!ovl_keep) begin
      ovl_lanes.delete();
      ovl_prev = 0;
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
  // read pad_value; returns the scratchpad address in a (-1 for padding). INT8 elements
  // in v[7:0] (sign in v[15:8]), BF16 elements in v[15:0].
  function void x_elem(ri_layer l, int oy, int ox, int k, output byte v, output bit p,
                       output longint a);
    bit [15:0] v16;
    x_elem16(l, oy, ox, k, v16, p, a);
    v = byte'(v16[7:0]);
  endfunction

  function void x_elem16(ri_layer l, int oy, int ox, int k, output bit [15:0] v,
                         output bit p, output longint a);
    int tap = k / l.cp();
    int ci = k % l.cp();
    int ky = tap / l.kw;
    int kx = tap % l.kw;
    int iy = oy * l.stride - l.pad_top + ky * l.dil;
    int ix = ox * l.stride - l.pad_left + kx * l.dil;
    if (iy < 0 || ix < 0 || iy >= l.in_h || ix >= l.in_w) begin
      v = l.dtype ? 16'(l.pad_value) : {8'h0, 8'(l.pad_value)};
      p = 0;
      a = -1;
      return;
    end
    a = l.in_base + longint'(iy) * l.in_row_pitch + longint'(ix) * l.in_pix_pitch +
        ci * l.ein();
    rd_elem(a, l.ein(), v, p);
  endfunction

  // Element of e bytes (1 or 2, little-endian) at a with the poison of its lanes.
  function void rd_elem(longint a, int e, output bit [15:0] v, output bit p);
    v = {8'h0, spm[a]};
    p = spm_lane_pois(a);
    if (e == 2) begin
      v[15:8] = spm[a + 1];
      p |= spm_lane_pois(a + 1);
      st_bclass[ri_fp::bclass(v)] = 1;
    end
  endfunction

  function bit range_pois(longint a, int n);
    for (int i = 0; i < n; i++) if (spm_pois[a + i]) return 1'b1;
    return 1'b0;
  endfunction

  function void exec_compute(bit [DESC_BITS-1:0] d, int cmd, inout cpl_rec_t r,
                             inout ri_exp_cpl_s c);
    ri_layer l = new();
    ri_tile_s tiles[$];
    ri_fmt_err_s ferr;
    int br;
    int kc;
    int ks;
    int nl = cfg.NUM_LANES;
    int np;
    int npg;
    int nslice;
    int wch;
    int acc[];
    bit accp[];
    longint nnz = 0;
    int nb;
    int pgi = 0;
    int pcount = 0;
    int first_rd_err = ERR_NONE;
    l.from_bits(d);
    last_layer = l;
    st_bands = 0;
    st_halo = 0;
    if (!l.check(d, cfg.SPM_BYTES)) begin
      r.status = CPL_ABORTED;
      r.err_class = ERR_DESC;
      c.check_detail = 0;
      // A band-streaming check: err_info {word, code}, err_addr the descriptor address.
      // Predicted but, as for every DESC record, not compared unless a test sets
      // check_detail (the codes of the other checks are not modelled).
      if (l.chk_code != 0) begin
        r.err_info = {16'h0, 8'(l.chk_word), 8'(l.chk_code)};
        r.err_addr_lo = cur_desc_addr[31:0];
        r.err_addr_hi = cur_desc_addr[39:32];
      end
      return;
    end
    ovl_step(l, cmd);
    cur_groups = 0;
    cmd_groups[cmd] = 0;
    // a K-slice is WIN_CH bytes per pixel: WIN_CH/4 INT8 or WIN_CH/8 BF16 tile columns
    wch = cfg.WIN_CH / l.ein();
    ks = wch / 4;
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
                     tiles, ferr, l.dtype);
    if (ferr.fail) begin
      r.status = CPL_ABORTED;
      r.err_class = ERR_FORMAT;
      r.err_info = {16'(ferr.brow), 12'(ferr.tpos), 4'(ferr.check)};
      r.err_addr_lo = ferr.addr[31:0];
      c.check_detail = 1;
      // outputs of an aborted layer are not defined (band streaming: the buffers)
      if (l.ext_io) mark_bufs_undefined(l);
      else mark_out_dontcare(l, cmd);
      return;
    end
    foreach (tiles[i]) nnz += tiles[i].count;
    st_bclass.delete();
    if (l.dtype == DT_BF16)
      foreach (tiles[i]) for (int j = 0; j < tiles[i].count; j++)
        st_bclass[ri_fp::bclass(tiles[i].bvals[j])] = 1;
    st_tiles = tiles.size();
    st_nnz = int'(nnz);
    st_groups = 0;
    st_split = 0;
    st_marker_jobs = 0;
    st_empty_brows = 0;
    st_bf_adj = 0;
    st_bf_pairs = 0;
    for (int b = 0; b < br; b++) begin
      bit any = 0;
      foreach (tiles[i]) if (tiles[i].brow == b) any = 1;
      if (!any) st_empty_brows++;
    end
    acc = new[l.out_c * np];
    accp = new[l.out_c * np];
    // INT32 zero, or binary32 +0.0: the first update adds to it
    foreach (acc[i]) begin
      acc[i] = 0;
      accp[i] = 0;
    end
    // A resident command is one band of every output pixel with the layer's bases; a
    // band-streaming command runs, band after band, the load of the band's input rows
    // into input buffer n mod 2, the loop nest over the band's pixels (window bases
    // IB[b] - r0*in_row_pitch, output base OB[b] - y0*out_row_pitch) and the store of
    // output buffer n mod 2. Run in this order, the stages leave the scratchpad as the
    // overlapped stages do: each stage only touches its own buffer, and the barriers
    // order the accesses to one buffer.
    nb = l.ext_io ? l.n_bands() : 1;
    post_begin(l);
    last_nz_macs = 0;
    for (int n = 0; n < nb; n++) begin
      ri_layer lb;
      int p_lo;
      int p_hi;
      int bnp;
      int bnpg;
      bit lane_p[longint unsigned];
      int nwr;
      lane_p.delete();
      lb = l;
      p_lo = 0;
      p_hi = np;
      if (l.ext_io) begin
        band_load(l, n, first_rd_err);
        lb = new();
        lb.from_bits(d);
        lb.in_base = int'(l.ib(n % 2) - longint'(l.band_r0(n)) * l.in_row_pitch);
        lb.out_base = int'(l.ob(n % 2) - longint'(l.band_y0(n)) * l.out_row_pitch);
        p_lo = l.band_y0(n) * l.out_w;
        p_hi = p_lo + l.band_nrows(n) * l.out_w;
      end
      bnp = p_hi - p_lo;
      bnpg = (bnp + nl - 1) / nl;
      // input lanes read by the window must be defined
      for (int p = p_lo; p < p_hi; p++)
        for (int tap = 0; tap < l.kh * l.kw; tap++) begin
          bit [15:0] v;
          bit pz;
          longint a;
          x_elem16(lb, p / l.out_w, p % l.out_w, tap * l.cp(), v, pz, a);
          if (a >= 0) spm_check_range(a, l.cp() * l.ein(), "activations");
        end
      // loop nest: pixel groups (never across bands) x K-slices x block rows, groups in
      // stream order; pgi counts pixel groups over the command (statistics of the first)
      for (int g = 0; g < bnpg; g++) begin
        int p0 = p_lo + g * nl;
        int pn = (p_hi - p0 < nl) ? p_hi - p0 : nl;
        for (int s = 0; s < nslice; s++) begin
          int kc0 = s * ks;
          bit job_has_group = 0;
          bit [15:0] xv[][];
          bit xp[][];
          xv = new[pn];
          xp = new[pn];
          for (int q = 0; q < pn; q++) begin
            int oy = (p0 + q) / l.out_w;
            int ox = (p0 + q) % l.out_w;
            xv[q] = new[wch];
            xp[q] = new[wch];
            for (int j = 0; j < wch; j++) begin
              longint a;
              if (4 * kc0 + j < l.kdim())
                x_elem16(lb, oy, ox, 4 * kc0 + j, xv[q][j], xp[q][j], a);
              else begin
                xv[q][j] = 0;
                xp[q][j] = 0;
              end
            end
          end
          for (int b = 0; b < br; b++) begin
            ri_tile_s seg[$];
            ri_slot_groups::segment(tiles, b, kc0, ks, seg);
            if (seg.size() == 0) continue;
            job_has_group = 1;
            if (l.dtype == DT_INT8)
              int8_segment(l, seg, b, kc0, pgi, p0, pn, np, xv, xp, acc, accp);
            else bf16_segment(l, seg, b, kc0, pgi, p0, pn, np, xv, xp, acc, accp);
          end
          if (!job_has_group && pgi == 0) st_marker_jobs++;
        end
        pgi++;
      end
      last_nz_macs += longint'(bnpg) * nnz * nl;
      post_rows(lb, acc, accp, p_lo, p_hi, lane_p, nwr);
      // poisoned lanes of the post-processor's writes, band by band (a band rewrites the
      // lanes of an output buffer with the data of other pixels)
      pcount += pc_per_write ? nwr : lane_p.num();
      if (l.ext_io) band_store(l, n, cmd);
    end
    st_bands = nb;
    st_halo = l.ext_io ? l.halo() : 0;
    r.nz_macs_lo = last_nz_macs[31:0];
    r.nz_macs_hi = last_nz_macs[63:32];
    if (fd_dump != 0 && !l.ext_io && longint'(np) * l.out_c * l.kdim() <= dump_max_macs)
      dump(l, tiles, acc);
    post_end(pcount, first_rd_err, r, c);
    cmd_groups[cmd] = cur_groups;
  endfunction

  // Band streaming, load of band n (dataflow chapter, Band streaming): input rows r0 ..
  // r1-1 from ext_in + r*in_row_pitch, in_w*in_pix_pitch bytes each, into input buffer
  // n mod 2 at (r - r0)*in_row_pitch. Poison and bus errors as for a DMA load: an error
  // response poisons the whole beat, a poisoned byte poisons its scratchpad lane, and a
  // lane the row covers in part keeps its old poison (read-modify-write).
  function void band_load(ri_layer l, int n, inout int first_err);
    int r0 = l.band_r0(n);
    int r1 = l.band_r1(n);
    longint sb = l.ib(n % 2);
    int nbytes = l.in_w * l.in_pix_pitch;
    int wby = cfg.WORD_BITS / 8;
    for (int y = r0; y < r1; y++) begin
      longint e0 = (l.ext_in + longint'(y) * l.in_row_pitch) & 40'hFF_FFFF_FFFF;
      longint s0 = sb + longint'(y - r0) * l.in_row_pitch;
      bit old_l[longint];
      lane_write_begin(s0, s0 + nbytes, old_l);
      for (int i = 0; i < nbytes; i++) begin
        longint unsigned e = (e0 + i) & 40'hFF_FFFF_FFFF;
        bit be = errs.rd_resp(e & ~longint'(wby - 1), wby) != 0;
        bit p = ext.rd_pois(e) | errs.rd_poison(e) | be;
        if (first_err == ERR_NONE && be) first_err = ERR_RD_BUS;
        if (first_err == ERR_NONE && p) first_err = ERR_RPOISON;
        spm[s0 + i] = ext.rd(e);
        spm_pois[s0 + i] = p;
        spm_def[s0 + i] = 1;
      end
      lane_write_end(s0, s0 + nbytes, old_l);
    end
  endfunction

  // Band streaming, store of band n: its rows from output buffer n mod 2, the
  // out_w*out_pix_pitch bytes of each, to ext_out + y*out_row_pitch (the bytes between
  // rows are not written). WPOISON is per 64-bit lane of the bus: a lane is poisoned when
  // any of its bytes written by the row came from a poisoned scratchpad lane.
  function void band_store(ri_layer l, int n, int cmd);
    int y0 = l.band_y0(n);
    longint sb = l.ob(n % 2);
    int nbytes = l.out_w * l.out_pix_pitch;
    for (int y = y0; y < y0 + l.band_nrows(n); y++) begin
      longint e0 = (l.ext_out + longint'(y) * l.out_row_pitch) & 40'hFF_FFFF_FFFF;
      longint s0 = sb + longint'(y - y0) * l.out_row_pitch;
      bit elp[longint unsigned];
      elp.delete();
      spm_check_range(s0, nbytes, "band store");
      for (int i = 0; i < nbytes; i++)
        if (spm_lane_pois(s0 + i)) elp[((e0 + i) & 40'hFF_FFFF_FFFF) >> 3] = 1;
      for (int i = 0; i < nbytes; i++) begin
        longint unsigned e = (e0 + i) & 40'hFF_FFFF_FFFF;
        put_ext(e, spm[s0 + i], elp.exists(e >> 3), cmd);
      end
    end
  endfunction

  // One INT8 segment: slot groups, each slot adds value x window[column] into the INT32
  // accumulator of its row tag (wrapping).
  function void int8_segment(ri_layer l, const ref ri_tile_s seg[$], input int b,
                             input int kc0, input int g, input int p0, input int pn,
                             input int np, const ref bit [15:0] xv[][],
                             const ref bit xp[][], ref int acc[], ref bit accp[]);
    ri_slot_s grp[$][$];
    int nsplit;
    ri_slot_groups::groups(seg, cfg.NUM_SLOTS, kc0, grp, nsplit);
    cur_groups += grp.size();
    if (g == 0) begin
      st_groups += grp.size();
      st_split += nsplit;
    end
    foreach (grp[gi]) begin
      foreach (grp[gi][si]) begin
        ri_slot_s sl = grp[gi][si];
        int m = 4 * b + sl.row;
        if (m >= l.out_c) continue;  // rows beyond M hold zero weights only
        for (int q = 0; q < pn; q++) begin
          acc[m * np + p0 + q] += int'(sl.val) * int'(byte'(xv[q][sl.wcol][7:0]));
          if (sl.pois || xp[q][sl.wcol]) accp[m * np + p0 + q] = 1;
        end
      end
    end
  endfunction

  // One BF16 segment: groups of quads in issue order; each quad gives, per pixel lane,
  // the sum (p0 + p1) + (p2 + p3) of its present positions (an absent position passes
  // the other operand), added into the binary32 accumulator of its row with one fadd.
  function void bf16_segment(ri_layer l, const ref ri_tile_s seg[$], input int b,
                             input int kc0, input int g, input int p0, input int pn,
                             input int np, const ref bit [15:0] xv[][],
                             const ref bit xp[][], ref int acc[], ref bit accp[]);
    ri_quad_s grp[$][$];
    bit pair = (cfg.NUM_SLOTS >= 32);
    ri_slot_groups::bf16_groups(seg, pair, grp);
    cur_groups += grp.size();
    if (g == 0) begin
      st_groups += grp.size();
      foreach (grp[gi]) begin
        if (grp[gi].size() == 2) st_bf_pairs++;
        // the next group updates a row of this one: the scheduler spaces them
        if (gi > 0) foreach (grp[gi][a]) foreach (grp[gi - 1][e])
          if (grp[gi][a].row == grp[gi - 1][e].row) st_bf_adj++;
      end
    end
    foreach (grp[gi]) begin
      foreach (grp[gi][qi]) begin
        ri_quad_s qd = grp[gi][qi];
        int m = 4 * b + qd.row;
        if (m >= l.out_c) continue;
        for (int q = 0; q < pn; q++) begin
          bit [31:0] pr[4];
          bit pp = 0;
          for (int cc = 0; cc < 4; cc++) begin
            int wc = 4 * (qd.col - kc0) + cc;
            if (!qd.present[cc]) continue;
            pr[cc] = ri_fp::bmul(qd.w[cc], xv[q][wc]);
            pp |= qd.wp[cc] | xp[q][wc];
          end
          acc[m * np + p0 + q] = ri_fp::fadd(acc[m * np + p0 + q], quad_sum(qd.present, pr));
          if (pp) accp[m * np + p0 + q] = 1;
        end
      end
    end
  endfunction

  static function bit [31:0] quad_sum(bit [3:0] present, bit [31:0] pr[4]);
    bit [31:0] s01;
    bit [31:0] s23;
    if (present[0] && present[1]) s01 = ri_fp::fadd(pr[0], pr[1]);
    else s01 = present[0] ? pr[0] : pr[1];
    if (present[2] && present[3]) s23 = ri_fp::fadd(pr[2], pr[3]);
    else s23 = present[2] ? pr[2] : pr[3];
    if ((present[0] || present[1]) && (present[2] || present[3])) return ri_fp::fadd(s01, s23);
    return (present[0] || present[1]) ? s01 : s23;
  endfunction

  // ---------------------------------------------------------------- pool
  function void exec_pool(bit [DESC_BITS-1:0] d, int cmd, inout cpl_rec_t r,
                          inout ri_exp_cpl_s c);
    ri_layer l = new();
    int np;
    int acc[];
    bit accp[];
    l.from_bits(d);
    last_layer = l;
    if (!l.check(d, cfg.SPM_BYTES)) begin
      r.status = CPL_ABORTED;
      r.err_class = ERR_DESC;
      c.check_detail = 0;
      // a BF16 alignment check: err_info {word, code}, err_addr the descriptor address
      if (l.chk_code != 0) begin
        r.err_info = {16'h0, 8'(l.chk_word), 8'(l.chk_code)};
        r.err_addr_lo = cur_desc_addr[31:0];
        r.err_addr_hi = cur_desc_addr[39:32];
      end
      return;
    end
    np = l.pixels();
    st_bclass.delete();
    st_bf_adj = 0;
    st_bf_pairs = 0;
    st_groups = 0;
    spm_check_range(l.param_base, 16 * l.out_c, "parameters");
    acc = new[l.out_c * np];
    accp = new[l.out_c * np];
    for (int m = 0; m < l.out_c; m++) begin
      for (int p = 0; p < np; p++) begin
        int oy = p / l.out_w;
        int ox = p % l.out_w;
        int wh = (l.mode == POOL_GAVG) ? l.in_h : l.kh;
        int ww = (l.mode == POOL_GAVG) ? l.in_w : l.kw;
        int y0 = (l.mode == POOL_GAVG) ? 0 : oy * l.stride - l.pad_top;
        int x0 = (l.mode == POOL_GAVG) ? 0 : ox * l.stride - l.pad_left;
        bit [15:0] mx = 0;
        bit any = 0;
        bit nan = 0;
        int isum = 0;
        bit [31:0] fsum = 0;
        bit pp = 0;
        // window in raster order: rows, then columns within a row
        for (int ky = 0; ky < wh; ky++) begin
          for (int kx = 0; kx < ww; kx++) begin
            int iy = y0 + ky;
            int ix = x0 + kx;
            bit [15:0] v;
            bit vp = 0;
            bit in_win = (iy >= 0 && ix >= 0 && iy < l.in_h && ix < l.in_w);
            if (in_win) begin
              longint a = l.in_base + longint'(iy) * l.in_row_pitch +
                          longint'(ix) * l.in_pix_pitch + m * l.ein();
              spm_check_range(a, l.ein(), "pool input");
              rd_elem(a, l.ein(), v, vp);
            end else begin
              if (l.mode == POOL_MAX) continue;  // padding positions are ignored
              v = l.dtype ? 16'(l.pad_value) : {8'h0, 8'(l.pad_value)};
            end
            pp |= vp;
            if (l.mode == POOL_MAX) begin
              if (l.dtype == DT_INT8) begin
                if (!any || byte'(v[7:0]) > byte'(mx[7:0])) mx = v;
              end else begin
                if (ri_fp::bf_is_nan(v)) nan = 1;
                else if (!any || ri_fp::bf_lt(mx, v) || (mx == 16'h8000 && v == 16'h0000))
                  mx = v;
              end
              any = 1;
            end else begin
              if (l.dtype == DT_INT8) isum += int'(byte'(v[7:0]));
              else fsum = ri_fp::fadd(fsum, ri_fp::bf2f(v));
            end
          end
        end
        if (l.mode == POOL_MAX && !any)
          ri_log::error($sformatf({"pool window of pixel %0d lies in the padding only: ",
                                   "its maximum is not defined (test error)"}, p));
        if (l.mode == POOL_MAX)
          acc[m * np + p] = (l.dtype == DT_INT8) ? int'(byte'(mx[7:0])) :
                            nan ? ri_fp::QNAN : ri_fp::bf2f(mx);
        else acc[m * np + p] = (l.dtype == DT_INT8) ? isum : fsum;
        accp[m * np + p] = pp;
      end
    end
    last_nz_macs = 0;
    post_process(l, acc, accp, r, c);
  endfunction

  // ---------------------------------------------------------------- output path
  // Loads the activation table of a command (64 entries after the last record).
  function void load_pwl(ri_layer l, output ri_pwl_s t, output bit any_pois);
    longint ta = l.param_base + 16 * l.out_c;
    any_pois = 0;
    spm_check_range(ta, 8 * 64, "activation table");
    for (int i = 0; i < 64; i++) begin
      t.bp[i] = ri_bbcsr::rd16(spm, ta + 8 * i);
      t.slope[i] = ri_bbcsr::rd16(spm, ta + 8 * i + 2);
      t.off[i] = ri_bbcsr::rd16(spm, ta + 8 * i + 4);
      t.pois[i] = range_pois(ta + 8 * i, 8);
      any_pois |= t.pois[i];
    end
  endfunction

  // Post-processing of every accumulator (or pooled value) acc[m * np + p] and the output
  // writes in HWC layout; poison follows the value, its parameter record, its residual
  // element and the activation table.
  function void post_process(ri_layer l, const ref int acc[], const ref bit accp[],
                             inout cpl_rec_t r, inout ri_exp_cpl_s c);
    bit lane_p[longint unsigned];
    int nwr;
    post_begin(l);
    post_rows(l, acc, accp, 0, l.pixels(), lane_p, nwr);
    post_end(pc_per_write ? nwr : lane_p.num(), ERR_NONE, r, c);
  endfunction

  // Start of a command's output path: statistics cleared, activation table read once.
  ri_pwl_s pp_tbl;
  bit      pp_tbl_pois;
  function void post_begin(ri_layer l);
    st_seg_hits.delete();
    st_nan_out = 0;
    st_inf_out = 0;
    pp_tbl_pois = 0;
    if (l.act == ACT_PWL) load_pwl(l, pp_tbl, pp_tbl_pois);
  endfunction

  // Record fields of the output path: poisoned lanes written, and the first data error
  // of the command's loads (band streaming), if any.
  function void post_end(int npois, int first_err, inout cpl_rec_t r, inout ri_exp_cpl_s c);
    r.poison_count = npois;
    if (npois != 0 || first_err != ERR_NONE) begin
      r.status = CPL_POISONED;
      r.err_class = first_err;
      c.check_detail = 0;
    end
  endfunction

  // Outputs of pixels p_lo .. p_hi-1 (raster order) at the layer's output base (a band's
  // base for band streaming); lane_p collects the poisoned scratchpad lanes written, nwr
  // counts the poisoned lanes of the post-processor's writes (post_writes).
  function void post_rows(ri_layer l, const ref int acc[], const ref bit accp[], input int p_lo,
                          input int p_hi, ref bit lane_p[longint unsigned], output int nwr);
    int np = l.pixels();
    bit pool_max = l.is_pool() && l.mode == POOL_MAX;
    bit ypa[];
    bit old_l[longint];
    ypa = new[(p_hi - p_lo) * l.out_c];
    post_lanes_old(l, p_lo, p_hi, old_l);
    for (int m = 0; m < l.out_c; m++) begin
      longint pa = l.param_base + 16 * m;
      int bias = ri_bbcsr::rd32(spm, pa);
      int mult = ri_bbcsr::rd32(spm, pa + 4);
      int shift = spm[pa + 8] & 8'h3F;
      byte zp = byte'(spm[pa + 9]);
      byte clo = byte'(spm[pa + 10]);
      byte chi = byte'(spm[pa + 11]);
      int res_mult = ri_bbcsr::rd16(spm, pa + 12);
      int res_shift = spm[pa + 14] & 8'h1F;
      byte res_zp = byte'(spm[pa + 15]);
      bit [15:0] blo = ri_bbcsr::rd16(spm, pa + 8);
      bit [15:0] bhi = ri_bbcsr::rd16(spm, pa + 10);
      bit pp = range_pois(pa & ~longint'(7), 16);
      for (int p = p_lo; p < p_hi; p++) begin
        int oy = p / l.out_w;
        int ox = p % l.out_w;
        longint off = longint'(oy) * l.out_row_pitch + longint'(ox) * l.out_pix_pitch +
                      m * l.eout();
        longint oa = l.out_base + off;
        longint ra = l.res_base + off;
        bit [15:0] res = 0;
        bit resp = 0;
        bit [15:0] y;
        int seg = -1;
        if (l.residual_en) begin
          spm_check_range(ra, l.eout(), "residual");
          rd_elem(ra, l.eout(), res, resp);
        end
        if (l.out_fmt == 0) begin
          longint q;
          longint v;
          if (pool_max) q = acc[m * np + p];
          else if (l.dtype == DT_INT8)
            q = ri_outpath::requant_q(acc[m * np + p], bias, mult, shift);
          else q = ri_outpath::bf16_q(acc[m * np + p], bias, mult);
          v = l.residual_en ? ri_outpath::residual_v(byte'(res[7:0]), res_zp, res_mult,
                                                     res_shift) : 0;
          y = {8'h0, ri_outpath::int8_tail(q, v, zp, clo, chi, l.act, pp_tbl, seg)};
        end else begin
          bit [31:0] f;
          if (pool_max) f = acc[m * np + p];
          else if (l.dtype == DT_INT8) f = ri_fp::i2f(acc[m * np + p] + bias);
          else f = ri_fp::fadd(acc[m * np + p], bias);
          y = ri_outpath::bf16_y(f, mult, l.residual_en, res);
          y = ri_outpath::bf16_act(y, l.act, blo, bhi, pp_tbl, seg);
          if (ri_fp::bf_is_nan(y)) st_nan_out++;
          if (y[14:0] == 15'h7F80) st_inf_out++;
        end
        if (seg >= 0) st_seg_hits[seg] = 1;
        begin
          bit yp = accp[m * np + p] | pp | resp | (seg >= 0 && pp_tbl_pois);
          ypa[(p - p_lo) * l.out_c + m] = yp;
          for (int i = 0; i < l.eout(); i++) begin
            spm[oa + i] = y[8*i +: 8];
            spm_pois[oa + i] = yp;
            spm_def[oa + i] = 1;
            if (yp) lane_p[(oa + i) >> 3] = 1;
          end
        end
      end
    end
    nwr = post_writes(l, ypa, p_lo, p_hi, old_l);
  endfunction

  // Poisoned lanes of the post-processor's writes for pixels p_lo .. p_hi-1, element
  // poison in ypa[(p - p_lo) * out_c + m]. The post-processor chapter (transpose buffer,
  // write port) writes, per job (an output-channel pass of 4*E channels over a pixel
  // group) and pixel, the pixel's channels of the pass word by word, and counts each
  // write's poisoned 64-bit sub-words; the command processor adds the counts up. A lane
  // written by two writes (two pixels, or two passes, sharing it) counts twice.
  // The lanes' poison in the scratchpad follows the writes (lane_write_end): old_l holds
  // the poison of every lane the writes touch, taken before them.
  function int post_writes(ri_layer l, const ref bit ypa[], input int p_lo, input int p_hi,
                           const ref bit old_l[longint]);
    int cpp = 4 * (cfg.ACC_BYTES / cfg.ACC_BANKS / (16 * cfg.NUM_LANES));
    int wby = cfg.WORD_BITS / 8;
    int n = 0;
    bit lfull[longint];
    bit lnew[longint];
    for (int p = p_lo; p < p_hi; p++) begin
      longint oa0 = l.out_base + longint'(p / l.out_w) * l.out_row_pitch +
                    longint'(p % l.out_w) * l.out_pix_pitch;
      for (int c0 = 0; c0 < l.out_c; c0 += cpp) begin
        int c1 = (c0 + cpp < l.out_c) ? c0 + cpp : l.out_c;
        longint w = -1;
        longint ca0 = 0;
        longint ca1 = 0;
        bit lp[longint];
        lp.delete();
        for (int m = c0; m <= c1; m++) begin
          longint a = oa0 + m * l.eout();
          // a write ends at a word boundary or after the pass's last channel
          if (m == c1 || a / wby != w) begin
            if (w >= 0) begin
              n += lp.num();
              for (longint ln = ca0 >> 3; ln <= (ca1 - 1) >> 3; ln++) begin
                if (8 * ln >= ca0 && 8 * ln + 8 <= ca1) lfull[ln] = 1;
                if (lp.exists(ln)) lnew[ln] = 1;
              end
            end
            lp.delete();
            w = a / wby;
            ca0 = a;
          end
          if (m == c1) break;
          ca1 = a + l.eout();
          if (ypa[(p - p_lo) * l.out_c + m]) lp[a >> 3] = 1;
        end
      end
    end
    // scratchpad chapter, read-modify-write: a sub-word written whole takes the write's
    // poison; one written in part keeps its old poison ORed with the new (a lane written
    // whole is written by no other write of the command, so the order does not matter)
    foreach (old_l[ln]) begin
      bit pz = lfull.exists(ln) ? lnew.exists(ln) : (old_l[ln] | lnew.exists(ln));
      for (int i = 0; i < 8; i++) spm_pois[8 * ln + i] = pz;
    end
    return n;
  endfunction

  // Poison of every lane the outputs of pixels p_lo .. p_hi-1 touch, before the writes.
  function void post_lanes_old(ri_layer l, input int p_lo, input int p_hi,
                               ref bit old_l[longint]);
    old_l.delete();
    for (int p = p_lo; p < p_hi; p++) begin
      longint oa0 = l.out_base + longint'(p / l.out_w) * l.out_row_pitch +
                    longint'(p % l.out_w) * l.out_pix_pitch;
      longint oa1 = oa0 + l.out_c * l.eout();
      for (longint ln = oa0 >> 3; ln <= (oa1 - 1) >> 3; ln++)
        if (!old_l.exists(ln)) old_l[ln] = spm_lane_pois(8 * ln);
    end
  endfunction

  // A write of bytes [a0, a1) in one stream (a DMA row): lanes it covers whole take the
  // poison of their written bytes, lanes it covers in part OR in their old poison
  // (old_l, taken by lane_write_begin); every byte of a lane then carries its poison.
  function void lane_write_begin(longint a0, longint a1, ref bit old_l[longint]);
    old_l.delete();
    for (longint ln = a0 >> 3; ln <= (a1 - 1) >> 3; ln++) old_l[ln] = spm_lane_pois(8 * ln);
  endfunction

  function void lane_write_end(longint a0, longint a1, const ref bit old_l[longint]);
    for (longint ln = a0 >> 3; ln <= (a1 - 1) >> 3; ln++) begin
      bit full = 8 * ln >= a0 && 8 * ln + 8 <= a1;
      bit newp = 0;
      bit pz;
      for (int i = 0; i < 8; i++)
        if (8 * ln + i >= a0 && 8 * ln + i < a1 && spm_pois[8 * ln + i]) newp = 1;
      pz = full ? newp : (old_l[ln] | newp);
      for (int i = 0; i < 8; i++) spm_pois[8 * ln + i] = pz;
    end
  endfunction

  // A band-streaming command that aborted: its buffers hold whatever its bands left.
  function void mark_bufs_undefined(ri_layer l);
    for (longint a = l.ib(0); a < l.ib(2) && a < cfg.SPM_BYTES; a++) spm_def[a] = 0;
    for (longint a = l.ob(0); a < l.ob(2) && a < cfg.SPM_BYTES; a++) spm_def[a] = 0;
  endfunction

  function void mark_out_dontcare(ri_layer l, int cmd);
    for (int p = 0; p < l.pixels(); p++) begin
      int oy = p / l.out_w;
      int ox = p % l.out_w;
      for (int m = 0; m < l.out_c * l.eout(); m++) begin
        longint oa = l.out_base + longint'(oy) * l.out_row_pitch +
                     longint'(ox) * l.out_pix_pitch + m;
        if (oa < cfg.SPM_BYTES) spm_def[oa] = 0;
      end
    end
  endfunction

  // Requantization of the numerics chapter (INT8 operands, INT8 output).
  static function byte requant(int acc, int bias, int mult, int shift, byte zp, byte clo,
                               byte chi, int act);
    ri_pwl_s t;
    int seg;
    return ri_outpath::int8_tail(ri_outpath::requant_q(acc, bias, mult, shift), 0, zp, clo,
                                 chi, act, t, seg);
  endfunction

  // Dumps one layer for the onnxruntime cross-check: the raw input tensor (HWC, Cp
  // channels), the weight matrix decoded densely from the tiles, and the accumulators.
  function void dump(ri_layer l, const ref ri_tile_s tiles[$], const ref int acc[]);
    int kd = l.kdim();
    byte wd[];
    int np = l.pixels();
    int cpn = l.cp();
    byte pv = byte'(l.pad_value[7:0]);
    if (l.dtype == DT_BF16) begin
      dump_bf16(l, tiles, acc);
      return;
    end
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

  // BF16 layer for the ml-dtypes / numpy cross-check: input (BF16 hex, HWC, Cp channels),
  // weights (BF16 hex, '-' where the image stores no element), binary32 accumulators, the
  // FP32 bias and scale of each channel, f2bf of every accumulator and the BF16 output
  // f2bf(fmul(fadd(acc, bias), scale)) before residual and activation.
  function void dump_bf16(ri_layer l, const ref ri_tile_s tiles[$], const ref int acc[]);
    int kd = l.kdim();
    int np = l.pixels();
    int cpn = l.cp();
    bit [15:0] wd[];
    bit wpres[];
    wd = new[l.out_c * kd];
    wpres = new[l.out_c * kd];
    foreach (wd[i]) begin
      wd[i] = 0;
      wpres[i] = 0;
    end
    foreach (tiles[t]) begin
      int vi = 0;
      for (int e = 0; e < 16; e++) begin
        if (tiles[t].pattern & (1 << (15 - e))) begin
          int m = 4 * tiles[t].brow + e / 4;
          int k = 4 * tiles[t].col + e % 4;
          if (m < l.out_c && k < kd) begin
            wd[m * kd + k] = tiles[t].bvals[vi];
            wpres[m * kd + k] = 1;
          end
          vi++;
        end
      end
    end
    $fdisplay(fd_dump, "BLAYER %0d %0d %0d %0d %0d %0d %0d %0d %04h %0d %0d %0d %0d %0d %0d %0d",
              n_dumped, l.mode, l.kh, l.kw, l.stride, l.dil, l.pad_top, l.pad_left,
              16'(l.pad_value), l.in_h, l.in_w, l.in_c, cpn, l.out_h, l.out_w, l.out_c);
    $fwrite(fd_dump, "X");
    for (int y = 0; y < l.in_h; y++)
      for (int x = 0; x < l.in_w; x++)
        for (int ci = 0; ci < cpn; ci++) begin
          longint xa = l.in_base + longint'(y) * l.in_row_pitch +
                       longint'(x) * l.in_pix_pitch + 2 * ci;
          $fwrite(fd_dump, " %02h%02h", spm[xa + 1], spm[xa]);
        end
    $fwrite(fd_dump, "\nW");
    foreach (wd[i]) begin
      if (wpres[i]) $fwrite(fd_dump, " %04h", wd[i]);
      else $fwrite(fd_dump, " -");
    end
    $fwrite(fd_dump, "\nACC");
    for (int m = 0; m < l.out_c; m++)
      for (int p = 0; p < np; p++) $fwrite(fd_dump, " %08h", acc[m * np + p]);
    $fwrite(fd_dump, "\nPAR");
    for (int m = 0; m < l.out_c; m++)
      $fwrite(fd_dump, " %08h %08h", ri_bbcsr::rd32(spm, l.param_base + 16 * m),
              ri_bbcsr::rd32(spm, l.param_base + 16 * m + 4));
    $fwrite(fd_dump, "\nF2BF");
    for (int m = 0; m < l.out_c; m++)
      for (int p = 0; p < np; p++) $fwrite(fd_dump, " %04h", ri_fp::f2bf(acc[m * np + p]));
    $fwrite(fd_dump, "\nY");
    for (int m = 0; m < l.out_c; m++) begin
      bit [31:0] bias = ri_bbcsr::rd32(spm, l.param_base + 16 * m);
      bit [31:0] scale = ri_bbcsr::rd32(spm, l.param_base + 16 * m + 4);
      for (int p = 0; p < np; p++)
        $fwrite(fd_dump, " %04h", ri_outpath::bf16_y(ri_fp::fadd(acc[m * np + p], bias), scale,
                                                     0, 0));
    end
    $fwrite(fd_dump, "\n");
    n_dumped++;
  endfunction
endclass
