// ri_test_ext_err_base: common part of the band-streaming error-path tests (compute commands
// with ext_io, formats chapter "Descriptors" and dataflow chapter "Band streaming").
// prep_ext() places a streaming layer: the weight image, the parameter records (and the
// residual tensor) resident in the scratchpad, loaded by DMA commands; the input tensor in
// external memory; two input and two output buffers of the sizes the descriptor checks ask
// for, preloaded with random data so every scratchpad word the block reads or partly
// writes holds a valid codeword. band() gives each band's rows and external ranges, so a
// test aims a fault at one band's load or store. The bus is the memory the tests ask for:
// 200-cycle read and write latency, reordering across IDs, interleaved read beats, ready
// backpressure and valid gaps. The evidence of a race or a drain comes from the AXI
// monitor's logs (AR, RLAST, error beats, write bursts with their B) and the probe
// monitor's MAC issue cycles. Expected records, captures and outputs of aborted commands
// come from the model (which leaves an aborted command's bytes optional but checks every
// byte it wrote); outputs_partial() takes them so check_partial() can count and report
// the bytes the aborted command wrote.
class ri_test_ext_err_base extends ri_test_err_base;
  localparam int UNIT = 256;  // buffer address and size unit (formats chapter)
  localparam int NEW_BURST_SLACK = 16;  // cycles an offered address may wait for ready

  typedef struct {
    ri_layer l;
    int      band_rows;
    int      in_buf;        // buffer fields in 256-byte units, as in the descriptor
    int      in_buf_size;
    int      out_buf;
    int      out_buf_size;
    longint  ext_in;
    longint  ext_out;
    int      nbands;
    int      idx;           // ring index of the compute command
  } ext_s;

  // model bytes of aborted commands (outputs_partial)
  bit [7:0] part_v[longint unsigned];
  bit       part_p[longint unsigned];

  function new(ri_env e, string n);
    super.new(e, n);
    random_bus = 0;
    bus_stream();
  endfunction

  // 200-cycle memory with reordering and backpressure.
  function void bus_stream();
    env.acfg.rd_lat_min   = 200;
    env.acfg.rd_lat_max   = 200;
    env.acfg.wr_lat_min   = 200;
    env.acfg.wr_lat_max   = 200;
    env.acfg.ar_bp_pct    = 20;
    env.acfg.aw_bp_pct    = 20;
    env.acfg.w_bp_pct     = 20;
    env.acfg.r_gap_pct    = 10;
    env.acfg.b_gap_pct    = 10;
    env.acfg.r_interleave = 1;
    env.acfg.reorder      = 1;
  endfunction

  // ---------------------------------------------------------------- band geometry
  function int in_span(ext_s s);
    return (s.band_rows - 1) * s.l.stride + s.l.dil * (s.l.kh - 1) + 1;
  endfunction

  // Buffer sizes in units that just hold one band (formats chapter, band fits its buffer).
  function int in_units(ri_layer l, int r);
    int span = (r - 1) * l.stride + l.dil * (l.kh - 1) + 1;
    int rows = (span < l.in_h) ? span : l.in_h;
    return (rows * l.in_row_pitch + UNIT - 1) / UNIT;
  endfunction

  function int out_units(ri_layer l, int r);
    int rows = (r < l.out_h) ? r : l.out_h;
    return (rows * l.out_row_pitch + UNIT - 1) / UNIT;
  endfunction

  // Band n: output rows y0 .. y0+rows-1, input rows r0 .. r1-1 (dataflow chapter).
  function void band(ext_s s, int n, output int y0, output int rows, output int r0,
                     output int r1);
    int top;
    y0   = n * s.band_rows;
    rows = (s.l.out_h - y0 < s.band_rows) ? s.l.out_h - y0 : s.band_rows;
    top  = y0 * s.l.stride - s.l.pad_top;
    r0   = (top < 0) ? 0 : top;
    r1   = (top + in_span(s) < s.l.in_h) ? top + in_span(s) : s.l.in_h;
  endfunction

  // External byte range [lo, hi] the load of band n reads (the rows' bytes).
  function void band_in_range(ext_s s, int n, output longint lo, output longint hi);
    int y0, rows, r0, r1;
    band(s, n, y0, rows, r0, r1);
    lo = s.ext_in + longint'(r0) * s.l.in_row_pitch;
    hi = s.ext_in + longint'(r1 - 1) * s.l.in_row_pitch + s.l.in_w * s.l.in_pix_pitch - 1;
  endfunction

  // External byte range [lo, hi] the store of band n writes.
  function void band_out_range(ext_s s, int n, output longint lo, output longint hi);
    int y0, rows, r0, r1;
    band(s, n, y0, rows, r0, r1);
    lo = s.ext_out + longint'(y0) * s.l.out_row_pitch;
    hi = s.ext_out + longint'(y0 + rows - 1) * s.l.out_row_pitch +
         s.l.out_w * s.l.out_pix_pitch - 1;
  endfunction

  // ---------------------------------------------------------------- descriptor
  // The compute descriptor of s: the layer's fields, ext_io and the band-streaming fields
  // (ext_in = {ext_in_hi, in_base_hi, in_base}, likewise ext_out).
  function bit [DESC_BITS-1:0] ext_bits(ext_s s);
    cmp_desc_t d;
    longint unsigned ei = s.ext_in;
    longint unsigned eo = s.ext_out;
    // the layer's own band fields too (its log line), but the encoding is written here
    s.l.ext_in       = s.ext_in;
    s.l.ext_out      = s.ext_out;
    s.l.in_buf       = s.in_buf;
    s.l.in_buf_size  = s.in_buf_size;
    s.l.out_buf      = s.out_buf;
    s.l.out_buf_size = s.out_buf_size;
    s.l.band_rows    = s.band_rows;
    d = s.l.to_bits();
    d.ext_io       = 1'b1;
    d.in_base      = ei[19:0];
    d.in_base_hi   = ei[31:20];
    d.ext_in_hi    = ei[39:32];
    d.out_base     = eo[19:0];
    d.out_base_hi  = eo[31:20];
    d.ext_out_hi   = eo[39:32];
    d.in_buf       = 12'(s.in_buf);
    d.in_buf_size  = 12'(s.in_buf_size);
    d.out_buf      = 12'(s.out_buf);
    d.out_buf_size = 12'(s.out_buf_size);
    d.band_rows    = 12'(s.band_rows);
    return d;
  endfunction

  // ---------------------------------------------------------------- operands
  // Weight image, parameter records and (with residual_en) residual tensor of l.
  function void operands(ri_layer l, ri_gen_wmat::sparsity_e sp, output byte unsigned img[],
                         output byte unsigned par[], output byte unsigned res[]);
    ri_wmat w;
    int     tiles;
    int     vbytes;
    int     res_n = (l.out_h - 1) * l.out_row_pitch + l.out_w * l.out_pix_pitch;
    w = ri_gen_wmat::gen(l.out_c, l.kh * l.kw, l.cp(), l.in_c, l.mode == MODE_DEPTHWISE, sp);
    ri_bbcsr::encode(w, sp == ri_gen_wmat::SP_DENSE, img, tiles, vbytes,
                     (l.mode == MODE_DEPTHWISE) ? l.cp() : 0);
    l.wt_tiles     = tiles;
    l.wt_val_bytes = vbytes;
    ri_gen_params::gen(l.out_c, l.kdim(), par);
    if (l.residual_en) ri_gen_params::gen_residual(par, l.out_c);
    if (l.act == ACT_PWL) begin
      byte unsigned tbl[];
      ri_gen_params::gen_pwl(ri_gen_params::PWL_SIGMOID, l.out_fmt, tbl);
      par = {par, tbl};
    end
    res = new[l.residual_en ? res_n : 0];
    foreach (res[i]) res[i] = 8'($urandom);
  endfunction

  // End of the weight image (exclusive): V + wt_val_bytes from wt_base.
  function int wt_end(ri_layer l);
    return l.wt_base + ri_bbcsr::val_off(l.br(), l.wt_tiles) + l.wt_val_bytes;
  endfunction

  // Exactly these bytes at scratchpad address a (any alignment), one DMA load.
  function longint load_bytes(int a, byte unsigned b[]);
    ri_dma_op op = new();
    longint   ea = ext_alloc(b.size() + 64);
    env.put_ext(ea, b);
    op.dir       = 0;
    op.ext_addr  = ea;
    op.spm_addr  = a;
    op.row_bytes = b.size();
    add_dma(op);
    return ea;
  endfunction

  // Random bytes over [a, a+n) (word aligned), in DMA loads of up to 32 KiB.
  function void spm_fill(int a, int n);
    for (int o = 0; o < n; o += 32768) begin
      byte unsigned b[];
      b = new[(n - o > 32768) ? 32768 : n - o];
      foreach (b[i]) b[i] = 8'($urandom);
      void'(load_bytes(a + o, b));
    end
  endfunction

  // A 1x1 INT8 convolution whose output pixels are dense (out_pix_pitch = out_c), the
  // output rows out_gap bytes apart beyond their pixels.
  function ri_layer ext_conv1x1(int h, int w, int c, int m, int out_gap = 0);
    ri_layer l = conv1x1(h, w, c, m);
    l.out_row_pitch = l.out_w * l.out_pix_pitch + out_gap;
    l.ext_io = 1;
    return l;
  endfunction

  // Places and queues a streaming layer with R output rows per band: DMA loads of the
  // weight image, the parameter records, the residual, and random data over all four
  // buffers, then the compute command. External input random, external output region
  // fresh (ext_out_off bytes past a 64-byte boundary).
  function ext_s queue_ext(ri_layer l, int r, ri_gen_wmat::sparsity_e sp,
                           int ext_in_off = 0, int ext_out_off = 0);
    ext_s         s;
    byte unsigned img[];
    byte unsigned par[];
    byte unsigned res[];
    byte unsigned act[];
    int           in_n = l.in_h * l.in_row_pitch;
    int           out_n = l.out_h * l.out_row_pitch;
    l.ext_io = 1;
    if (l.out_pix_pitch != l.out_c * l.eout())
      ri_log::error("queue_ext: output pixels must be dense");
    operands(l, sp, img, par, res);
    l.wt_base    = spm_alloc(img.size());
    l.param_base = spm_alloc(par.size());
    if (l.residual_en) l.res_base = spm_alloc(res.size());
    load_blob(l.wt_base, img);
    load_blob(l.param_base, par);
    if (l.residual_en) load_blob(l.res_base, res);
    s.l            = l;
    s.band_rows    = r;
    s.in_buf_size  = in_units(l, r);
    s.out_buf_size = out_units(l, r);
    spm_next       = (spm_next + UNIT - 1) / UNIT * UNIT;
    s.in_buf       = spm_alloc(2 * UNIT * s.in_buf_size) / UNIT;
    s.out_buf      = spm_alloc(2 * UNIT * s.out_buf_size) / UNIT;
    spm_fill(UNIT * s.in_buf, 2 * UNIT * s.in_buf_size);
    spm_fill(UNIT * s.out_buf, 2 * UNIT * s.out_buf_size);
    begin
      byte unsigned guard[];
      guard = new[4 * WBY];
      load_blob(spm_alloc(4 * WBY), guard);
    end
    act = new[in_n];
    foreach (act[i]) act[i] = 8'($urandom);
    s.ext_in = ext_alloc(in_n + 2 * WBY) + ext_in_off;
    env.put_ext(s.ext_in, act);
    s.ext_out = ext_alloc(out_n + 64) + ext_out_off;
    s.nbands  = (l.out_h + r - 1) / r;
    l.tag     = tag_next++;
    s.idx     = next_idx();
    add(ext_bits(s));
    ri_log::info($sformatf("streaming layer %s", l.sprint()));
    return s;
  endfunction

  // Band index of a failing band load (is_store 0) or store (1), from the probe on the
  // band sequencer (ri_probe_mon: band loads or stores finished when the report came;
  // each runs one band at a time in band order, so that is the failing band's index).
  // The first report of class cls from cycle t0 must name band exp_band; returns it.
  function int check_band_index(string what, int cls, longint t0, bit is_store, int exp_band);
    ri_probe_mon::err_s e[$];
    int b;
    env.prb.find_errs(cls, t0, e);
    if (e.size() == 0) begin
      ri_log::error($sformatf("%s: the probe saw no report of class %0d", what, cls));
      return -1;
    end
    b = is_store ? e[0].st_band : e[0].ld_band;
    ri_log::info($sformatf("%s: report at cycle %0d during band %0d's %s (probe)", what, e[0].t,
                           b, is_store ? "store" : "load"));
    if (b != exp_band)
      ri_log::error($sformatf("%s: the failing %s is band %0d's, expected band %0d", what,
                              is_store ? "store" : "load", b, exp_band));
    return b;
  endfunction

  // Model command number of ring index idx.
  function int cmd_of(int idx);
    return env.model.exp_cpl[rec_k(idx)].cmd;
  endfunction

  // ---------------------------------------------------------------- aborted outputs
  // The external bytes of model command cmd become optional, but every byte the block
  // writes there must still be the model's value and poison (check_partial, which judges
  // the command of the latest call).
  function void outputs_partial(int cmd);
    longint lo = cpl_base;
    longint hi = cpl_base + 32 * (1 << ring_log2);
    part_v.delete();
    part_p.delete();
    foreach (env.model.exp_part_cmd[a])
      if (env.model.exp_part_cmd[a] == cmd) begin
        part_v[a] = env.model.exp_part_v[a];
        part_p[a] = env.model.exp_part_p[a];
      end
    foreach (env.model.exp_wr_cmd[a])
      if (env.model.exp_wr_cmd[a] == cmd && !(a >= lo && a < hi)) begin
        part_v[a] = env.model.exp_wr[a];
        part_p[a] = env.model.exp_wr_pois[a];
      end
    outputs_maybe(cmd);
  endfunction

  // Compares every byte written to a range of outputs_partial() with the model; returns
  // the number of such bytes written.
  function int check_partial(string what);
    int nw = 0;
    int nbad = 0;
    foreach (env.mon.wr_log[i]) begin
      ri_axi_wr_txn t = env.mon.wr_log[i];
      if (t.epoch != env.sb.epoch) continue;
      foreach (t.bytes[a]) begin
        if (!part_v.exists(a)) continue;
        nw++;
        if (t.bytes[a] != part_v[a] || t.pois[a] != part_p[a]) begin
          if (++nbad <= 8)
            ri_log::error($sformatf("%s: aborted command wrote %02h poison %0d at %010h, %s",
                                    what, t.bytes[a], t.pois[a], a,
                                    $sformatf("model %02h poison %0d", part_v[a], part_p[a])));
        end
      end
    end
    ri_log::info($sformatf("%s: aborted command wrote %0d of its %0d output bytes (%0d wrong)",
                           what, nw, part_v.num(), nbad));
    return nw;
  endfunction

  // ---------------------------------------------------------------- bus evidence
  // Load bursts (IDs LOAD0, LOAD1) issued before cycle t and not answered (RLAST) before t.
  function int ld_out_at(longint t);
    int n = 0;
    foreach (env.mon.ar_log_t[i])
      if (env.mon.ar_log_t[i] < t && env.mon.ar_log_id[i] inside {AXI_ID_LOAD0, AXI_ID_LOAD1})
        n++;
    foreach (env.mon.rl_log_t[i])
      if (env.mon.rl_log_t[i] < t && env.mon.rl_log_id[i] inside {AXI_ID_LOAD0, AXI_ID_LOAD1})
        n--;
    return n;
  endfunction

  // Store bursts issued before cycle t without a B response before t.
  function int st_out_at(longint t);
    int n = 0;
    foreach (env.mon.wr_log[i]) begin
      ri_axi_wr_txn x = env.mon.wr_log[i];
      if (x.id == AXI_ID_STORE && x.t_aw < t && (x.t_b < 0 || x.t_b >= t)) n++;
    end
    foreach (env.mon.aw_pend[i]) if (env.mon.aw_pend[i].id == AXI_ID_STORE) n++;
    return n;
  endfunction

  // Live counts (the monitor's state in the current cycle).
  function int ld_live();
    return env.mon.rd_out_id[AXI_ID_LOAD0] + env.mon.rd_out_id[AXI_ID_LOAD1];
  endfunction

  function int st_live();
    int n = env.mon.b_pend[AXI_ID_STORE].size();
    foreach (env.mon.aw_pend[i]) if (env.mon.aw_pend[i].id == AXI_ID_STORE) n++;
    return n;
  endfunction

  // MAC issue cycles in [t0, t1] (probe monitor, log_dense).
  function int mac_in(longint t0, longint t1);
    int n = 0;
    foreach (env.prb.mac_t[i]) if (env.prb.mac_t[i] >= t0 && env.prb.mac_t[i] <= t1) n++;
    return n;
  endfunction

  // Cycle of the RLAST of the AR logged at index i (AXI order within an ID), -1 none.
  function longint rlast_of(int i);
    int id = env.mon.ar_log_id[i];
    int pos = 0;
    for (int j = 0; j < i; j++) if (env.mon.ar_log_id[j] == id) pos++;
    foreach (env.mon.rl_log_t[j])
      if (env.mon.rl_log_id[j] == id) begin
        if (pos == 0) return env.mon.rl_log_t[j];
        pos--;
      end
    return -1;
  endfunction

  // First R beat with an error response or RPOISON at or after t0, -1 none.
  function longint first_err_beat(longint t0);
    foreach (env.mon.r_err_log_t[i])
      if (env.mon.r_err_log_t[i] >= t0) return env.mon.r_err_log_t[i];
    return -1;
  endfunction

  // Waits until a load burst and a store burst are outstanding while the MAC array issues
  // (a band load, a band compute and a band store in flight at once); returns 0 after
  // timeout cycles.
  task wait_all_in_flight(longint timeout, output bit ok);
    longint c0 = env.cycle();
    ok = 0;
    while (env.cycle() - c0 < timeout) begin
      @(posedge env.axi_vif.clk);
      if (ld_live() > 0 && st_live() > 0 && env.irq_vif.p_mac_valid === 1'b1) begin
        ok = 1;
        return;
      end
    end
  endtask

  // At cycle t: a load and a store outstanding and the MAC array issuing within w cycles.
  function bit all_in_flight_at(string what, longint t, int w = 4);
    int nl = ld_out_at(t);
    int ns = st_out_at(t);
    int nm = mac_in(t - w, t + w);
    ri_log::info($sformatf("%s at cycle %0d: %0d load and %0d store bursts outstanding, %s",
                           what, t, nl, ns,
                           $sformatf("%0d MAC issue cycles within %0d cycles", nm, w)));
    return nl > 0 && ns > 0 && nm > 0;
  endfunction

  // The record of ring index idx was written only after every load and store burst
  // issued before it had its response; one flush and a DMA abort between the event at
  // t_evt and the record, and no load or store burst issued while the abort held.
  // Returns the record's address-phase cycle.
  function longint check_drained(string what, int idx, longint t_evt);
    cpl_rec_t r;
    longint   t_rec;
    int       cmd = cmd_of(idx);
    int       nf;
    if (!written_rec(cmd, r)) begin
      ri_log::error($sformatf("%s: record %0d not written", what, idx));
      return -1;
    end
    t_rec = env.sb.seen_aw[cmd];
    nf = env.prb.n_flush(t_evt, t_rec);
    ri_log::info($sformatf(
                 "%s: event at %0d with %0d load / %0d store bursts outstanding, record at %0d",
                 what, t_evt, ld_out_at(t_evt + 1), st_out_at(t_evt + 1), t_rec));
    if (ld_out_at(t_rec) != 0)
      ri_log::error($sformatf("%s: record written at cycle %0d with %0d load bursts unanswered",
                              what, t_rec, ld_out_at(t_rec)));
    if (st_out_at(t_rec) != 0)
      ri_log::error($sformatf("%s: record written at cycle %0d with %0d store bursts unanswered",
                              what, t_rec, st_out_at(t_rec)));
    if (nf != 1)
      ri_log::error($sformatf("%s: %0d flush pulses between the event and the record", what,
                              nf));
    begin
      longint t_rise = -1;
      int     n_new = 0;
      foreach (env.prb.abort_rise_t[i])
        if (env.prb.abort_rise_t[i] >= t_evt && env.prb.abort_rise_t[i] <= t_rec && t_rise < 0)
          t_rise = env.prb.abort_rise_t[i];
      foreach (env.prb.flush_t[i])
        if (env.prb.flush_t[i] >= t_evt && env.prb.flush_t[i] <= t_rec)
          ri_log::info($sformatf("%s: flush at %0d, DMA abort from %0d", what,
                                 env.prb.flush_t[i], t_rise));
      if (t_rise < 0)
        ri_log::error($sformatf("%s: no DMA abort between the event and the record", what));
      else begin
        // no new burst once the abort holds: an address already offered may still be
        // accepted (AXI), so the window starts NEW_BURST_SLACK cycles after the rise
        foreach (env.mon.ar_log_t[i])
          if (env.mon.ar_log_t[i] > t_rise + NEW_BURST_SLACK && env.mon.ar_log_t[i] < t_rec &&
              env.mon.ar_log_id[i] inside {AXI_ID_LOAD0, AXI_ID_LOAD1})
            n_new++;
        foreach (env.mon.wr_log[i])
          if (env.mon.wr_log[i].t_aw > t_rise + NEW_BURST_SLACK && env.mon.wr_log[i].t_aw < t_rec
              && env.mon.wr_log[i].id == AXI_ID_STORE)
            n_new++;
        if (n_new != 0)
          ri_log::error($sformatf("%s: %0d load or store bursts issued while the abort held",
                                  what, n_new));
      end
    end
    return t_rec;
  endfunction
endclass
