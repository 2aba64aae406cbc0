// ri_test_int4_ovl: command overlap across weight types (formats chapter, Command overlap;
// dataflow chapter, Command overlap). Five independent resident compute commands, each
// with its own operands and three pixel groups, run behind one doorbell in this order:
// INT8, INT4 with INT8 activations (W4A8), BF16, INT4 with BF16 activations (W4A16), INT8;
// every command after the first has wait_prev = 0. The operands are loaded by DMA commands
// first; the outputs are stored afterwards and compared with the model, with the records.
// From the accumulator's group stream (ri_int4_probe: the first group after each change of
// operand type and INT4 flag) the test checks that the commands' groups came in that order
// (five runs of one kind each) and, for each pair, that the overlap happened: the later
// command's first group reached the accumulator before the earlier command's record was
// handed to the writer (probe p_rec_take). +SHAPE=1|3 selects 1x1 or 3x3 kernels.
class ri_test_int4_ovl extends ri_test_base;
  ri_int4_probe prb4;
  int           kk = 1;

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("SHAPE=%d", kk));
    prb4 = new(e);
    max_cycles = 3000000;
  endfunction

  function ri_layer mk(bit dt, bit int4, int gs);
    ri_layer l;
    int c = (CFG.NUM_LANES < 16) ? 36 : 80;
    int m = (CFG.NUM_LANES < 16) ? 12 : 32;
    if (int4) l = ri_test_int4::mk((kk == 1) ? MODE_MATMUL : MODE_CONV, kk,
                                   ri_test_int4::cp_for(kk, gs, 2, 0), m, gs, dt);
    else begin
      l = ri_test_int4::mk((kk == 1) ? MODE_MATMUL : MODE_CONV, kk, c, m, 32, dt);
      l.wt_int4 = 0;
      l.wt_gsel = 0;
    end
    // three pixel groups
    l.stride = 1;
    l.in_h = 3;
    l.in_w = CFG.NUM_LANES;
    l.out_h = l.in_h;
    l.out_w = l.in_w;
    l.in_row_pitch = l.in_pix_pitch * l.in_w;
    l.out_row_pitch = l.out_pix_pitch * l.out_w;
    return l;
  endfunction

  virtual task body();
    bit dts[5] = '{DT_INT8, DT_INT8, DT_BF16, DT_BF16, DT_INT8};
    bit i4s[5] = '{0, 1, 0, 1, 0};
    ri_layer ls[5];
    bit [DESC_BITS-1:0] ds[5];
    fork
      prb4.run();
    join_none
    spm_next = 0;
    foreach (ls[i]) begin
      ls[i] = mk(dts[i], i4s[i], 32 << $urandom_range(3));
      ls[i].wait_prev = (i == 0);
      ls[i] = queue_feat(ls[i], ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_SIGMOID, 0);
      ds[i] = pending.pop_back();
      void'(pending_irq.pop_back());
      submit(0);
      wait_done();
    end
    foreach (ds[i]) add(ds[i]);
    prb4.clear();
    prb4.on = 1;
    env.prb.clear();
    submit();
    wait_done();
    prb4.on = 0;
    foreach (ls[i]) sample_feat(ls[i], int'(ri_gen_wmat::SP_RAND50));
    foreach (prb4.chg[i])
      ri_log::info($sformatf("int4_ovl: groups of dtype %0d int4 %0d from cycle %0d",
                             prb4.chg[i].dtype, prb4.chg[i].int4, prb4.chg[i].t));
    if (prb4.chg.size() != 5) ri_log::error($sformatf(
        "int4_ovl: %0d runs of one operand type on the group stream, 5 commands", prb4.chg.size()));
    else
      for (int i = 0; i < 5; i++) begin
        if (prb4.chg[i].dtype != dts[i] || prb4.chg[i].int4 != i4s[i])
          ri_log::error($sformatf("int4_ovl: run %0d has dtype %0d int4 %0d, command %0d %0d", i,
                                  prb4.chg[i].dtype, prb4.chg[i].int4, dts[i], i4s[i]));
        if (i > 0) begin
          longint tr = env.prb.rec_time(ls[i-1].tag);
          if (tr < 0)
            ri_log::error($sformatf("int4_ovl: record of command %0d not seen", i - 1));
          else if (prb4.chg[i].t >= tr)
            ri_log::error($sformatf({"int4_ovl: no overlap between commands %0d and %0d: the ",
                                     "later one's first group at %0d, the earlier record at %0d"},
                                    i - 1, i, prb4.chg[i].t, tr));
          else ri_log::info($sformatf("int4_ovl: commands %0d and %0d overlapped by %0d cycles",
                                      i - 1, i, tr - prb4.chg[i].t));
        end
      end
    foreach (ls[i]) store_blob(ls[i].out_base, ls[i].out_h * ls[i].out_row_pitch);
    submit();
    wait_done();
  endtask
endclass
