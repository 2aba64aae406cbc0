// ri_test_ext_desc: the band-streaming descriptor checks of the formats chapter. A valid
// band-streaming convolution (3x3, padding 1, residual, several bands) runs first; then,
// in one ring, one descriptor per band-streaming check, each derived from the valid one
// with one field broken so that this check is the first to fail (band_rows 0, output
// pixel pitch not dense, input and output rows above 65535 bytes, a buffer pair of size
// 0 or past the scratchpad, buffers too small for a band, input and output buffers
// overlapping, a buffer over the weight image, the parameter records or the residual),
// a pool command with ext_io, a resident command with a band field set, and the valid
// command again. Every broken one must complete ABORTED with class DESC and the queue
// continue; the band-streaming rejects carry err_info {word, check code} and the
// descriptor address, and the valid command runs again exactly as the model predicts.
// The test also checks that the model rejects each variant with the check it was built
// for (its own check order), and fails when a variant could not be built. The buffers
// lie below the resident operands, each operand on its own 256-byte units.
class ri_test_ext_desc extends ri_test_ext;
  function new(ri_env e, string n);
    super.new(e, n);
    self_check = 0;
    // the variants need more ring slots than the default 16
    ring_log2 = 5;
    // buffers below the resident operands, each operand in its own 256-byte units, so
    // a buffer pair moved onto one operand overlaps no earlier-checked region
    fix_bufs_first = 1;
    align_res = 1;
  endfunction

  // Queues variant v of layer l, expected to fail check code (0: a generic DESC check).
  function void variant(ri_layer v, int code, string what);
    v.tag = tag_next++;
    if (v.check(v.to_bits(), CFG.SPM_BYTES))
      ri_log::error($sformatf("ext_desc: variant '%s' passes the model's checks", what));
    else if (v.chk_code != code)
      ri_log::error($sformatf("ext_desc: variant '%s' fails check %02h, built for %02h", what,
                              v.chk_code, code));
    else ri_log::info($sformatf("ext_desc: variant '%s' (check %02h)", what, code));
    add(v.to_bits());
  endfunction

  // Queues the first candidate the model rejects with check code; fails when none does.
  function void pick(ri_layer c[$], int code, string what);
    foreach (c[i])
      if (!c[i].check(c[i].to_bits(), CFG.SPM_BYTES) && c[i].chk_code == code) begin
        variant(c[i], code, what);
        return;
      end
    ri_log::error({"ext_desc: no variant '", what, "' could be built"});
  endfunction

  function ri_layer dup(ri_layer l);
    ri_layer v = new();
    v.from_bits(l.to_bits());
    return v;
  endfunction

  virtual task body();
    ri_layer l;
    ri_layer v;
    int      in_rows;
    int      out_rows;
    int      e;
    read_ext_args();
    g.residual = 1;
    g.fix_mode = MODE_CONV;
    g.fix_k = 3;
    g.fix_pad = 1;
    g.fix_stride = 1;
    g.fix_dil = 1;
    g.min_bands = 2;
    g.band_kind = ri_gen_layer::BAND_ANY;
    g.fix_act = ACT_RELU;
    // in_w >= 2 so that an input row can pass 65535 bytes
    for (int t = 0; t < 50; t++) begin
      draw_ext(l);
      if (l.in_w >= 2 && l.n_bands() >= 2) break;
    end
    l = queue_ext(l, ri_gen_wmat::SP_RAND50);
    submit();
    wait_done();
    e = l.eout();
    in_rows = (l.in_span() < l.in_h) ? l.in_span() : l.in_h;
    out_rows = (l.band_rows < l.out_h) ? l.band_rows : l.out_h;
    v = dup(l);
    v.band_rows = 0;
    variant(v, ri_layer::DCHK_BAND_ROWS, "band_rows 0");
    v = dup(l);
    v.out_pix_pitch = l.out_c * e + e;
    v.out_row_pitch = l.out_w * v.out_pix_pitch;
    variant(v, ri_layer::DCHK_EXT_OUT_PITCH, "output pixels not dense");
    v = dup(l);
    v.in_pix_pitch = 65535 / l.in_w + 1;
    variant(v, ri_layer::DCHK_EXT_IN_ROW, "input row above 65535 bytes");
    v = dup(l);
    v.out_c = 65535 / (l.out_w * e) + 1;
    v.out_pix_pitch = v.out_c * e;
    variant(v, ri_layer::DCHK_EXT_OUT_ROW, "output row above 65535 bytes");
    v = dup(l);
    v.in_buf_size = 0;
    variant(v, ri_layer::DCHK_IN_BUF_RANGE, "input buffer size 0");
    v = dup(l);
    v.in_buf = CFG.SPM_BYTES / 256 - 2 * l.in_buf_size + 1;
    variant(v, ri_layer::DCHK_IN_BUF_RANGE, "input buffer pair past the scratchpad");
    v = dup(l);
    v.out_buf_size = 0;
    variant(v, ri_layer::DCHK_OUT_BUF_RANGE, "output buffer size 0");
    v = dup(l);
    v.out_buf = CFG.SPM_BYTES / 256 - 2 * l.out_buf_size + 1;
    variant(v, ri_layer::DCHK_OUT_BUF_RANGE, "output buffer pair past the scratchpad");
    v = dup(l);
    v.in_row_pitch = 256 * l.in_buf_size / in_rows + 1;
    variant(v, ri_layer::DCHK_IN_BUF_SIZE, "input buffer below a band");
    v = dup(l);
    v.out_row_pitch = 256 * l.out_buf_size / out_rows + 1;
    variant(v, ri_layer::DCHK_OUT_BUF_SIZE, "output buffer below a band");
    begin
      ri_layer c[$];
      c.delete();
      v = dup(l);
      v.out_buf = l.in_buf + 1;
      c.push_back(v);
      v = dup(l);
      v.in_buf = l.out_buf + 1;
      c.push_back(v);
      v = dup(l);
      v.out_buf = l.in_buf;
      c.push_back(v);
      pick(c, ri_layer::DCHK_BUF_OVERLAP, "input and output buffers overlap");
    end
    // a buffer pair moved onto a resident region (the first candidate the model rejects
    // with the intended check is taken)
    begin
      int targets[3] = '{l.wt_base, l.param_base, l.res_base};
      int codes[3] = '{ri_layer::DCHK_BUF_WEIGHTS, ri_layer::DCHK_BUF_PARAMS,
                       ri_layer::DCHK_BUF_RESIDUAL};
      string names[3] = '{"weight image", "parameter records", "residual tensor"};
      foreach (targets[k]) begin
        ri_layer c[$];
        c.delete();
        v = dup(l);
        v.in_buf = targets[k] / 256;
        c.push_back(v);
        v = dup(l);
        v.out_buf = targets[k] / 256;
        c.push_back(v);
        pick(c, codes[k], {"a buffer pair over the ", names[k]});
      end
    end
    // pool with ext_io, and band fields on a resident command
    v = g.make_pool(POOL_MAX, 2, 2, 0, DT_INT8, 4);
    v.ext_io = 1;
    v.band_rows = 1;
    v.in_buf = l.in_buf;
    v.in_buf_size = l.in_buf_size;
    v.out_buf = l.out_buf;
    v.out_buf_size = l.out_buf_size;
    v.param_base = l.param_base;
    variant(v, 0, "pool with ext_io");
    v = dup(l);
    v.ext_io = 0;
    v.in_base = l.ib(0);
    v.out_base = l.ob(0);
    variant(v, 0, "resident command with band fields");
    // the valid command again
    v = dup(l);
    v.tag = tag_next++;
    add(v.to_bits());
    store_exact(int'(l.ib(0)), 512 * l.in_buf_size);
    store_exact(int'(l.ob(0)), 512 * l.out_buf_size);
    submit();
    // the band-streaming rejects: err_info {word, code} and err_addr are compared
    foreach (env.model.exp_cpl[i])
      if (env.model.exp_cpl[i].rec.err_class == ERR_DESC) begin
        if (env.model.exp_cpl[i].rec.err_info[7:0] >= 8'h50)
          env.model.exp_cpl[i].check_detail = 1;
        ri_log::info($sformatf("ext_desc: record %0d rejected, err_info %08h%s",
                               env.model.exp_cpl[i].rec.desc_index,
                               env.model.exp_cpl[i].rec.err_info,
                               env.model.exp_cpl[i].check_detail ? " (compared)" : ""));
      end
    wait_done();
  endtask
endclass
