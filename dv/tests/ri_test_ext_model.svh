// ri_test_ext_model: the band-streaming part of the reference model on its own (the block is reset
// and its registers programmed, but it never gets a doorbell). Random band-streaming layers of
// every mode, operand type, output format, activation, residual and band kind are queued as
// ri_test_ext queues them and executed by the model only; each is then checked by
// ri_test_ext::check_model (a resident run of the same layer in a second model, the last band in
// each buffer, nz_macs per band), and the model's expected external writes must be exactly the
// out_w*out_pix_pitch bytes of every output row. +LAYERS=<n> (40).
class ri_test_ext_model extends ri_test_ext;
  function new(ri_env e, string n);
    super.new(e, n);
    nlayers = 40;
  endfunction

  // Like submit(), without the doorbell write: only the model executes the descriptors.
  function void model_submit();
    int n = pending.size();
    for (int i = 0; i < n; i++)
      env.put_ext_bits(ring_base + 64 * ((prod + i) & ((1 << ring_log2) - 1)), pending[i]);
    prod = (prod + n) & 16'hFFFF;
    pending.delete();
    pending_irq.delete();
    env.model.doorbell(prod);
  endfunction

  // Every expected write into the external output region lies in an output row.
  function void check_rows(ri_layer l);
    int rowb = l.out_w * l.out_pix_pitch;
    int n = 0;
    longint lo = l.ext_out;
    longint hi = l.ext_out + longint'(l.out_h) * l.out_row_pitch;
    foreach (env.model.exp_wr[a])
      if (a >= lo && a < hi) begin
        n++;
        if ((a - lo) % l.out_row_pitch >= rowb)
          ri_log::error($sformatf("model self-check: write at %010h between output rows", a));
      end
    if (n != l.out_h * rowb)
      ri_log::error($sformatf("model self-check: %0d bytes written for %0d output bytes", n,
                              l.out_h * rowb));
  endfunction

  // Ends the simulation itself: the final checks of the flow judge the block's traffic,
  // and there is none.
  virtual task body();
    int n_ok = 0;
    read_ext_args();
    void'($value$plusargs("LAYERS=%d", nlayers));
    rand_feat = 1;
    for (int i = 0; i < nlayers; i++) begin
      ri_layer                l;
      ri_gen_wmat::sparsity_e sp;
      int                     e0 = ri_log::n_err;
      sp = ri_gen_wmat::sparsity_e'($urandom_range(ri_gen_wmat::SP_NUM - 1));
      g.dtype = $urandom_range(1);
      g.out_fmt = $urandom_range(1);
      g.residual = $urandom_range(1);
      g.fix_act = $urandom_range(3);
      g.fix_mode = -1;
      g.band_kind = -1;
      g.min_bands = 1;
      draw_ext(l);
      env.model.exp_wr.delete();
      l = queue_ext(l, sp, 0,
                    ri_gen_params::pwl_kind_e'($urandom_range(ri_gen_params::PWL_NUM - 1)));
      model_submit();
      check_model(l, last_act);
      check_rows(l);
      sample_feat(l, int'(sp), -1);
      if (ri_log::n_err == e0) n_ok++;
    end
    ri_log::info($sformatf("%0d of %0d band-streaming layers agree with the resident model",
                           n_ok, nlayers));
    ri_log::finish();
  endtask
endclass
