// ri_test_err_latency: recovery latency after a failed command (requirements, section 8:
// the next command issues its first read within 64 cycles of the last outstanding
// response). Memory latency 100..200 cycles, no backpressure, so many bursts are
// outstanding when the command fails. Two failures, each followed by a queued load:
//   load aborted by ERR_POLICY.RD_BUS on a DECERR beat a quarter into its range;
//   store aborted by a SLVERR B on its third burst.
// From the bus monitor: every burst of the failed command must have completed (RLAST or
// B) before the next command's first AR, and that AR must come at most 64 cycles after
// the failed command's last response. Both figures are printed and asserted.
// +PART=ext (err_latency_ext_v/_s): the same two failures, each followed by a
// band-streaming compute command (ext_io, a 1x1 INT8 convolution of several bands whose
// weights, parameters and buffers were loaded beforehand): its first read is its first
// band load, an AR in its external input range; measured and asserted the same way, and
// the streaming command's outputs and record are compared with the model.
class ri_test_err_latency extends ri_test_err_base;
  localparam int LIMIT = 64;
  string part = "resident";

  function new(ri_env e, string n);
    super.new(e, n);
    random_bus = 0;
    void'($value$plusargs("PART=%s", part));
  endfunction

  // A band-streaming 1x1 INT8 convolution: queues the loads of its weights, parameters
  // and preloaded buffers, puts its input in external memory, and returns its descriptor
  // with the external byte range of its input.
  function bit [DESC_BITS-1:0] ext_layer(output longint lo, output longint hi);
    ri_gen_layer  g = new();
    ri_layer      l = new();
    ri_wmat       w;
    byte unsigned act[];
    byte unsigned img[];
    byte unsigned par[];
    byte unsigned buf_i[];
    int           tiles;
    int           vbytes;
    l.mode = MODE_CONV;
    l.in_h = 4;
    l.in_w = (WBY == 32) ? 16 : 4;
    l.in_c = (WBY == 32) ? 32 : 8;
    l.out_h = l.in_h;
    l.out_w = l.in_w;
    l.out_c = (WBY == 32) ? 32 : 8;
    l.in_pix_pitch = l.cp();
    l.in_row_pitch = l.cp() * l.in_w;
    g.band_kind = ri_gen_layer::BAND_ONE;
    g.slack_pct = 0;
    g.make_band(l);
    w = ri_gen_wmat::gen(l.out_c, 1, l.cp(), l.in_c, 0, ri_gen_wmat::SP_RAND50);
    ri_bbcsr::encode(w, 0, img, tiles, vbytes, 0);
    ri_gen_params::gen(l.out_c, l.kdim(), par);
    l.wt_base = spm_alloc(img.size());
    l.param_base = spm_alloc(par.size());
    l.wt_tiles = tiles;
    l.wt_val_bytes = vbytes;
    load_blob(l.wt_base, img);
    load_blob(l.param_base, par);
    g.place_bufs(l, spm_next);
    spm_next = (spm_next + 255) / 256 * 256;
    buf_i = new[512 * l.in_buf_size];
    foreach (buf_i[i]) buf_i[i] = 8'($urandom);
    load_blob(int'(l.ib(0)), buf_i);
    buf_i = new[512 * l.out_buf_size];
    foreach (buf_i[i]) buf_i[i] = 8'($urandom);
    load_blob(int'(l.ob(0)), buf_i);
    begin
      byte unsigned guard[];
      guard = new[4 * WBY];
      load_blob(spm_alloc(4 * WBY), guard);
    end
    act = new[l.in_h * l.in_row_pitch];
    foreach (act[i]) act[i] = 8'($urandom);
    l.ext_in = ext_alloc(act.size() + 256) + g.ext_in_off;
    env.put_ext(l.ext_in, act);
    l.ext_out = ext_alloc(l.out_h * l.out_row_pitch + 256) + g.ext_out_off;
    l.tag = tag_next++;
    if (!l.check(l.to_bits(), CFG.SPM_BYTES))
      ri_log::error($sformatf("test layout: streaming layer rejected by the model (code %02h)",
                              l.chk_code));
    // an AR of the band loads starts at the beat holding ext_in, or above
    lo = l.ext_in & ~longint'(WBY - 1);
    hi = l.ext_in + act.size() - 1;
    ri_log::info($sformatf("next command: %s", l.sprint()));
    return l.to_bits();
  endfunction

  // First AR at or after t0 with an address in [lo, hi].
  function longint first_ar(longint t0, longint unsigned lo, longint unsigned hi);
    foreach (env.mon.ar_log_t[i])
      if (env.mon.ar_log_t[i] >= t0 && env.mon.ar_log_addr[i] >= lo &&
          env.mon.ar_log_addr[i] <= hi)
        return env.mon.ar_log_t[i];
    return -1;
  endfunction

  task measure(string what, longint t0, bit is_store, longint unsigned flo,
               longint unsigned fhi, longint unsigned nlo, longint unsigned nhi);
    longint t_next = first_ar(t0, nlo, nhi);
    longint t_last = -1;
    int n_bursts = 0;
    int n_done = 0;
    if (t_next < 0) begin
      ri_log::error({what, ": the next command issued no read"});
      return;
    end
    if (!is_store) begin
      foreach (env.mon.ar_log_t[i])
        if (env.mon.ar_log_t[i] >= t0 && env.mon.ar_log_addr[i] >= flo &&
            env.mon.ar_log_addr[i] <= fhi)
          n_bursts++;
      foreach (env.mon.rl_log_t[i])
        if (env.mon.rl_log_t[i] >= t0 && env.mon.rl_log_t[i] < t_next &&
            env.mon.rl_log_id[i] inside {AXI_ID_LOAD0, AXI_ID_LOAD1}) begin
          n_done++;
          t_last = env.mon.rl_log_t[i];
        end
    end else begin
      foreach (env.mon.wr_log[i]) begin
        ri_axi_wr_txn t = env.mon.wr_log[i];
        if (t.t_aw < t0 || t.addr < flo || t.addr > fhi) continue;
        n_bursts++;
        if (t.t_b >= 0 && t.t_b < t_next) begin
          n_done++;
          if (t.t_b > t_last) t_last = t.t_b;
        end
      end
    end
    ri_log::info($sformatf("%s: %0d bursts of the failed command, %0d answered before %s",
                           what, n_bursts, n_done, "the next command's first read"));
    if (n_done != n_bursts || n_bursts == 0)
      ri_log::error($sformatf("%s: %0d of %0d bursts answered before %s", what, n_done,
                              n_bursts, "the next command's first read"));
    $display("PERF recovery_%s cycles=%0d target<=%0d (last response cycle %0d, next AR %0d)",
             what, t_next - t_last, LIMIT, t_last, t_next);
    if (t_last >= 0 && t_next - t_last > LIMIT)
      ri_log::error($sformatf("%s: next command's first read %0d cycles after %s, limit %0d",
                              what, t_next - t_last, "the last response", LIMIT));
  endtask

  virtual task body();
    int n = (WBY == 32) ? 32768 : 4096;
    int ra;
    int rb;
    int idx;
    longint t0;
    longint e1;
    longint e2;
    longint e2hi;
    bit ext = (part == "ext");
    bit [DESC_BITS-1:0] xd[2];
    longint xlo[2];
    longint xhi[2];
    if (part != "resident" && part != "ext") ri_log::error({"unknown +PART=", part});
    env.acfg.ideal();
    env.acfg.rd_lat_min = 100;
    env.acfg.rd_lat_max = 200;
    env.acfg.wr_lat_min = 100;
    env.acfg.wr_lat_max = 200;
    ra = spm_region(n);
    rb = spm_alloc(n);
    if (ext) for (int i = 0; i < 2; i++) xd[i] = ext_layer(xlo[i], xhi[i]);
    submit();
    wait_done();
    // ---- aborted load
    set_policy(1 << 0);
    idx = next_idx();
    e1 = load_to(rb, n);
    env.errs.add_rd(e1 + n / 4, e1 + n / 4, AXI_RESP_DECERR, 0);
    if (ext) begin
      add(xd[0]);
      e2 = xlo[0];
      e2hi = xhi[0];
    end else begin
      e2 = load_to(rb, 2048);
      e2hi = e2 + 2048;
    end
    t0 = env.cycle();
    submit();
    wait_done();
    check_case("aborted load", idx, CPL_ABORTED, ERR_RD_BUS);
    if (ext) check_case("streaming command after the aborted load", idx + 1, CPL_OK, ERR_NONE);
    measure(ext ? "ext_after_load_abort" : "after_load_abort", t0, 0, e1, e1 + n, e2, e2hi);
    // ---- aborted store
    idx = next_idx();
    e1 = store_from(ra, n);
    void'(env.errs.add_wr_rule(AXI_ID_STORE, e1, e1 + n - 1, 2, AXI_RESP_SLVERR, 0));
    if (ext) begin
      add(xd[1]);
      e2 = xlo[1];
      e2hi = xhi[1];
    end else begin
      e2 = load_to(rb, 2048);
      e2hi = e2 + 2048;
    end
    t0 = env.cycle();
    submit();
    wait_done();
    check_case("aborted store", idx, CPL_ABORTED, ERR_WR_BUS);
    if (ext) check_case("streaming command after the aborted store", idx + 1, CPL_OK, ERR_NONE);
    measure(ext ? "ext_after_store_abort" : "after_store_abort", t0, 1, e1, e1 + n, e2, e2hi);
  endtask
endclass
