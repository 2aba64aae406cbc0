// ri_test_err_fifo: parity errors injected into internal FIFOs (INJ target 4, FIFO ID in
// INJ_MASK[3:0], field in INJ_MASK[4]: 0 data, 1 control), +FIELD=ctrl|data. For every
// FIFO ID 0..15 (0-3 command processor, 4-5 weight decoder, 6-7 window, 8 scheduler, 9-10
// accumulator, 11-12 post-processor, 13-15 DMA) a single shot is armed and three
// independent commands run: a compute command (operands loaded beforehand, outputs not
// read), a store and a load. The next write into that FIFO gets its parity flipped:
//   ctrl  ERR_FIFO_CTRL, a command error: the command that wrote the FIFO aborts;
//   data  ERR_FIFO_DATA with ERR_POLICY.FIFO_DATA set, so the command aborts as well
//         (without the policy the poisoned data would make the outputs unpredictable).
// Which of the three commands writes a given FIFO is the unit's choice, so the test
// requires: the shot was applied (INJ_CTRL.ARM cleared), and either exactly one of the
// three records is ABORTED with the class while the others complete as the model
// predicts, or, for a FIFO written outside any command, no record is aborted and the
// first-error capture holds the class. The next iteration's commands show recovery.
class ri_test_err_fifo extends ri_test_err_base;
  string field = "ctrl";

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("FIELD=%s", field));
  endfunction

  virtual task body();
    ri_layer l;
    bit [DESC_BITS-1:0] cmp;
    int ra;
    int rb;
    int nb = (WBY == 32) ? 2048 : 512;
    bit ctrl = (field == "ctrl");
    int cls = ctrl ? ERR_FIFO_CTRL : ERR_FIFO_DATA;
    bit [31:0] v;
    l = (WBY == 32) ? conv1x1(4, 4, 64, 16) : conv1x1(2, 2, 16, 8);
    l = queue_layer_x(l, ri_gen_wmat::SP_RAND50, 0);
    cmp = pending.pop_back();
    void'(pending_irq.pop_back());
    ra = spm_region(nb);
    rb = spm_alloc(nb);
    submit();
    wait_done();
    if (!ctrl) set_policy(1 << 4);
    for (int id = 0; id < 16; id++) begin
      int idx;
      int nab = 0;
      int which = -1;
      ri_layer c = new();
      c.from_bits(cmp);
      c.tag = tag_next++;
      clear_first();
      arm(INJ_TGT_FIFO, 73'(id) | (73'(ctrl) << 4));
      idx = next_idx();
      add(c.to_bits());
      void'(store_from(ra, nb));
      void'(load_to(rb, nb));
      submit();
      wait_done();
      check_applied($sformatf("FIFO %0d", id));
      for (int j = 0; j < 3; j++) begin
        cpl_rec_t r;
        if (written_rec(env.model.exp_cpl[rec_k(idx + j)].cmd, r) && r.status == CPL_ABORTED) begin
          nab++;
          which = j;
        end
      end
      ri_log::info($sformatf("FIFO %0d %s: aborted command %0d of 3", id, field, which));
      if (nab > 1) ri_log::error($sformatf("FIFO %0d: %0d commands aborted by one shot", id, nab));
      if (which >= 0) begin
        int k = rec_k(idx + which);
        set_rec(k, CPL_ABORTED, cls);
        if (which == 1) outputs_maybe(env.model.exp_cpl[k].cmd);
        if (which == 2) spm_undef(rb, nb);
        check_rec($sformatf("FIFO %0d", id), idx + which, CPL_ABORTED, cls);
      end else begin
        rd(REG_ERR_FIRST0, v);
        if (!v[0] || int'(v[11:8]) != cls)
          ri_log::error($sformatf({"FIFO %0d %s: no command aborted and ERR_FIRST0 %08h holds ",
                                   "no class %0d report"}, id, field, v, cls));
      end
      spm_undef(l.out_base, l.out_h * l.out_row_pitch);
    end
  endtask
endclass
