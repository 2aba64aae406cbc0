// ri_test_err_fifo: parity errors injected into every internal storage of the errors
// chapter (Internal FIFO parity: IDs 0..28; INJ target 4, ID in INJ_MASK[4:0], field bit
// INJ_MASK[5]: 0 data, 1 control), +FIELD=ctrl|data, +IDS=the IDs of this run in order
// (ranges and commas, for example 0-22,24-26,23). For each ID a single shot is armed and
// three independent commands run: a resident INT8 1x1 convolution with a residual add and
// the activation table (act = 3), so that every compute storage is written (the residual
// word buffers, ID 17, only by a residual command; the table, ID 19, only by act = 3), a
// DMA store and a DMA load (operands loaded beforehand; the convolution's outputs are
// not read). The expected outcome comes from the model's rendering of the chapter's rows
// (ri_fifo_par::outcome): the field actually flipped, class, source and detail of the
// report, the command that first writes the storage (compute, store, load, the next
// descriptor fetch, or the next AXI write burst, which is the compute's completion
// record), and whether it aborts, is rejected or stops the block. ERR_POLICY.FIFO_DATA is
// set, so a data-field error aborts the command that wrote the storage (the poisoned
// completion path is ri_test_err_fifo_res). Checked for every ID: the shot applied
// (INJ_CTRL.ARM cleared by the block) or, for a storage these commands do not write, still
// armed; each of the three records; the first-error capture (valid, class, source,
// address 0, the detail the chapter defines, MULTI for a rejected descriptor); and
// IRQ_STATUS (CMD_ERR exactly when a record is ABORTED, FATAL never). A fatal outcome
// (control field of IDs 23, 27, 28, and IDs 27, 28 with either field value) ends the run,
// so it must be the last ID of its run: STATUS.FATAL, IRQ_STATUS.FATAL, o_irq_fatal,
// RING_CONS stopped at the first record not written and no record from it on; with ID 28
// no further W beat leaves, so the stuck write burst stays outstanding at the end.
// ID 15 (the accumulator's error-report queue) is written only when an uncorrectable
// accumulator word is reported; an accumulator injection would need the injection
// register at the same time, so none of these commands writes it: the shot must stay
// armed and nothing be reported.
class ri_test_err_fifo extends ri_test_err_base;
  string field = "ctrl";
  string ids_arg = "0-28";
  int    ids[$];

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("FIELD=%s", field));
    void'($value$plusargs("IDS=%s", ids_arg));
  endfunction

  // "0-22,24-26,23" -> 0 .. 22, 24, 25, 26, 23
  function void parse_ids(string s);
    int a = -1;
    int lo = -1;
    int i = 0;
    ids.delete();
    while (i <= s.len()) begin
      byte ch = (i < s.len()) ? s[i] : ",";
      if (ch >= "0" && ch <= "9") a = ((a < 0) ? 0 : 10 * a) + (ch - "0");
      else if (ch == "-") begin
        lo = a;
        a = -1;
      end else if (ch == ",") begin
        if (a < 0) ri_log::error({"cannot parse +IDS=", s});
        else if (lo >= 0) for (int k = lo; k <= a; k++) ids.push_back(k);
        else ids.push_back(a);
        lo = -1;
        a = -1;
      end else ri_log::error({"cannot parse +IDS=", s});
      i++;
    end
  endfunction

  // Fatal error: the block stops issuing; records from ring index idx on are never
  // written.
  task check_fatal(string what, int idx, int rb, int nb);
    bit [31:0] v;
    for (int i = 0; i < 400; i++) begin
      rd(REG_STATUS, v);
      if (v[2]) break;
      repeat (40) @(posedge env.apb_vif.pclk);
    end
    if (!v[2]) ri_log::error($sformatf("%s: STATUS %08h, FATAL never set", what, v));
    rd(REG_IRQ_STATUS, v);
    if (!v[IRQ_FATAL]) ri_log::error($sformatf("%s: IRQ_STATUS %08h without FATAL", what, v));
    repeat (10) @(posedge env.axi_vif.clk);
    if (!env.irqm.level(2)) ri_log::error({what, ": o_irq_fatal not high"});
    repeat (2000) @(posedge env.axi_vif.clk);
    rd(REG_RING_CONS, v);
    if (v[15:0] != 16'(idx))
      ri_log::error($sformatf("%s: RING_CONS %0d after the fatal error, expected %0d", what,
                              v[15:0], idx));
    no_records_from(idx);
    spm_undef(rb, nb);
    env.sb.expect_fatal = 1;
  endtask

  // The compute command: INT8 1x1 convolution with residual and activation table.
  function ri_layer compute_layer();
    ri_layer l = (WBY == 32) ? conv1x1(4, 4, 64, 16) : conv1x1(2, 2, 16, 8);
    l.residual_en = 1;
    l.act = ACT_PWL;
    return l;
  endfunction

  virtual task body();
    ri_layer l;
    bit [DESC_BITS-1:0] cmp;
    int ra;
    int rb;
    int nb = (WBY == 32) ? 2048 : 512;
    bit ctrl = (field == "ctrl");
    bit [31:0] v;
    if (field != "ctrl" && field != "data") ri_log::error({"unknown +FIELD=", field});
    parse_ids(ids_arg);
    foreach (ids[i]) begin
      ri_fifo_par::out_s o = ri_fifo_par::outcome(ids[i], ctrl, 1 << POL_FIFO_DATA);
      if (ids[i] >= FIFO_IDS) ri_log::error($sformatf("+IDS: %0d names no storage", ids[i]));
      if (o.outcome == ri_fifo_par::O_FATAL && i != ids.size() - 1)
        ri_log::error($sformatf("+IDS: fatal ID %0d is not the last of the run", ids[i]));
    end
    l = queue_feat(compute_layer(), ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_SIGMOID, 0);
    cmp = pending.pop_back();
    void'(pending_irq.pop_back());
    ra = spm_region(nb);
    rb = spm_alloc(nb);
    submit();
    wait_done();
    set_policy(1 << POL_FIFO_DATA);
    env.apb.wr(REG_IRQ_ENABLE, 32'((1 << IRQ_DONE) | (1 << IRQ_FATAL)));
    foreach (ids[n]) begin
      int                 id = ids[n];
      ri_fifo_par::out_s  o = ri_fifo_par::outcome(id, ctrl, policy);
      int                 idx;
      int                 wk;  // ring offset of the writing command
      int                 nab = 0;
      int                 est;
      int                 ecls;
      bit                 exp_cmd_err = 0;
      string              what;
      longint             da;
      ri_layer            c = new();
      what = $sformatf("FIFO %0d %s (field %0d, %s %s)", id, field, o.field,
                       ri_fifo_par::wname(o.writer), ri_fifo_par::oname(o.outcome));
      c.from_bits(cmp);
      c.tag = tag_next++;
      clear_first();
      // CMD_ERR and FATAL cleared (DONE stays: the end-of-test check reads it)
      env.apb.wr(REG_IRQ_STATUS, 32'((1 << IRQ_CMD_ERR) | (1 << IRQ_FATAL)));
      // ARM low first: the register file refuses a mask write while armed
      env.apb.wr(REG_INJ_CTRL, 32'(INJ_TGT_FIFO));
      arm(INJ_TGT_FIFO, 73'(id) | (73'(ctrl) << INJ_FIFO_CTRL_BIT));
      rd(REG_INJ_CTRL, v);
      if (!v[INJ_ARM]) ri_log::error($sformatf("%s: INJ_CTRL %08h, the shot did not arm", what, v));
      idx = next_idx();
      da = ring_base + 64 * (idx & ((1 << ring_log2) - 1));
      add(c.to_bits());
      void'(store_from(ra, nb));
      void'(load_to(rb, nb));
      submit();
      ri_log::info({what, ": expected"});
      case (o.writer)
        ri_fifo_par::W_STORE: wk = 1;
        ri_fifo_par::W_LOAD: wk = 2;
        default: wk = 0;
      endcase
      if (o.outcome == ri_fifo_par::O_FATAL) begin
        // the fetch (23) and the first AXI write (28, the compute's record) stop the
        // block before the compute's record; the B tracker (27) stops it at the store
        int fidx = idx + ((o.writer == ri_fifo_par::W_STORE) ? 1 : 0);
        if (o.writer == ri_fifo_par::W_AXI_WR) allow_outstanding = 1;
        check_fatal(what, fidx, rb, nb);
        check_applied(what);
        check_first(what, o.cls, o.src, 1, 0, o.info_mask, o.info);
        break;
      end
      // the model's records, with the writer's replaced by the chapter's outcome
      ri_fifo_par::expect_rec(o, est, ecls);
      if (o.outcome == ri_fifo_par::O_REJECT) begin
        int k = rec_k(idx);
        ri_exp_cpl_s x = env.model.exp_cpl[k];
        x.rec.tag = 0;
        x.rec.nz_macs_hi = 0;
        x.rec.nz_macs_lo = 0;
        if (x.irq_en) env.model.n_irq_done--;
        x.irq_en = 0;
        env.model.exp_cpl[k] = x;
        set_rec(k, CPL_ABORTED, ERR_RPOISON, 1, 0, da, 0);
      end else if (est >= 0) begin
        int k = rec_k(idx + wk);
        set_rec(k, est, ecls, o.info_mask != 0, o.info, 0);
        if (o.writer == ri_fifo_par::W_STORE) outputs_maybe(env.model.exp_cpl[k].cmd);
        if (o.writer == ri_fifo_par::W_LOAD) spm_undef(rb, nb);
      end
      wait_done();
      // the shot: applied (ARM cleared by the block) or, not written, still armed
      rd(REG_INJ_CTRL, v);
      if (o.outcome == ri_fifo_par::O_NONE) begin
        if (!v[INJ_ARM])
          ri_log::error($sformatf("%s: INJ_CTRL %08h, the shot was applied", what, v));
      end else if (v[INJ_ARM]) begin
        ri_log::error($sformatf("%s: INJ_CTRL %08h still armed", what, v));
      end
      env.apb.wr(REG_INJ_CTRL, 32'(INJ_TGT_FIFO));
      repeat (20) @(posedge env.axi_vif.clk);
      for (int j = 0; j < 3; j++) begin
        int k = rec_k(idx + j);
        cpl_rec_t r;
        if (written_rec(env.model.exp_cpl[k].cmd, r) && r.status == CPL_ABORTED) nab++;
        if (env.model.exp_cpl[k].rec.status == CPL_ABORTED) exp_cmd_err = 1;
        if (j == 0 && o.outcome == ri_fifo_par::O_REJECT)
          check_rec(what, idx, CPL_ABORTED, ERR_RPOISON, 1, da, 32'hFFFF_FFFF, 0);
        else if (j == wk && est >= 0)
          check_rec(what, idx + j, est, ecls, 1, 0, o.info_mask, o.info);
        else
          check_rec(what, idx + j, int'(env.model.exp_cpl[k].rec.status),
                    int'(env.model.exp_cpl[k].rec.err_class));
      end
      ri_log::info($sformatf("%s: %0d of 3 records aborted", what, nab));
      if (o.outcome == ri_fifo_par::O_NONE) begin
        rd(REG_ERR_FIRST0, v);
        if (v[0])
          ri_log::error($sformatf("%s: ERR_FIRST0 %08h, expected no error report", what, v));
      end else begin
        check_first(what, o.cls, o.src, 1, 0, o.info_mask, o.info);
        if (o.outcome == ri_fifo_par::O_REJECT) begin
          rd(REG_ERR_FIRST0, v);
          if (!v[1])
            ri_log::error($sformatf("%s: ERR_FIRST0 %08h without MULTI (the rejection's %s",
                                    what, v, "RPOISON report)"));
        end
      end
      // interrupts: CMD_ERR exactly when a record of the three is ABORTED, never FATAL
      rd(REG_IRQ_STATUS, v);
      if (v[IRQ_CMD_ERR] != exp_cmd_err || v[IRQ_FATAL])
        ri_log::error($sformatf("%s: IRQ_STATUS %08h, expected CMD_ERR %0d and no FATAL", what,
                                v, exp_cmd_err));
      spm_undef(l.out_base, l.out_h * l.out_row_pitch);
    end
  endtask
endclass
