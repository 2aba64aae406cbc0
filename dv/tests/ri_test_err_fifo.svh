// ri_test_err_fifo: parity errors injected into every internal storage of the errors
// chapter (Internal FIFO parity: IDs 0..35; INJ target 4, ID in INJ_MASK[5:0], field bit
// INJ_MASK[6]: 0 data, 1 control), +FIELD=ctrl|data, +IDS=the IDs of this run in order
// (ranges and commas, for example 0-22,24-26,23). +WT=a8|a16 makes the compute command's
// weights INT4 (G = 32, W4A8 or W4A16 activations), so that the INT4-only storages are
// written (ID 30, the scheduler's scale-record buffer; the decoder's ID 29 likewise);
// without it the compute is INT8 and they are not written. +POL=poison leaves
// ERR_POLICY.FIFO_DATA clear (a data-field error completes the writing command POISONED
// instead of aborting it). For each ID a single shot is armed while
// the block is idle and handed to the reference model (inject_fifo), then three
// independent commands run: a resident INT8 1x1 convolution with a residual add and the
// activation table (act = 3), so that every compute storage is written (the residual word
// buffers, ID 17, only by a residual command; the table, ID 19, only by act = 3), a DMA
// store and a DMA load (operands loaded beforehand; the convolution's outputs are not
// read). The model predicts from the errors chapter's rows (ri_fifo_par): the command that
// first writes the storage (compute, store, load, the next descriptor fetch, or the next
// AXI write burst, which is the compute's completion record, or the B of that record),
// the report (class, source,
// detail), and whether that command aborts, is rejected or stops the block, with the
// records, error log and interrupts that follow. ERR_POLICY.FIFO_DATA is set (unless
// +POL=poison), so a data-field error aborts the command that wrote the storage (the
// poisoned completion path is also ri_test_err_fifo_res). Checked for every ID against the model: INJ_CTRL.ARM (cleared
// by the block when the shot was applied, still set for a storage these commands do not
// write); each of the three records (status, class, detail and address where predicted),
// then every byte by the scoreboard at the end (the bytes of a store a data-field error
// aborted by value only: which lane leaves poisoned is a cycle-level event); the
// first-error capture (valid, class,
// source, address, detail, MULTI, tag); and IRQ_STATUS DONE, CMD_ERR and FATAL. A fatal
// outcome (control field of ID 23, and IDs 27, 28 and 31 to 35 with either field value) ends
// the run, so it must be the last ID of its run: STATUS.FATAL, IRQ_STATUS.FATAL,
// o_irq_fatal, RING_CONS stopped at the model's consumer index and no record from it on;
// with ID 28 no further W beat leaves, so the stuck write burst stays outstanding at the
// end. ID 15 (the accumulator's error-report queue) is written only when an uncorrectable
// accumulator word is reported; an accumulator injection would need the injection
// register at the same time, so none of these commands writes it: the shot stays armed
// and nothing is reported.
class ri_test_err_fifo extends ri_test_err_base;
  string field = "ctrl";
  string ids_arg = "0-28";
  string wts = "";
  string pol_arg = "abort";
  int    ids[$];

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("FIELD=%s", field));
    void'($value$plusargs("IDS=%s", ids_arg));
    void'($value$plusargs("WT=%s", wts));
    void'($value$plusargs("POL=%s", pol_arg));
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

  // Fatal error: the block stops issuing; the records the model does not expect (from
  // its consumer index idx on) are never written (the scoreboard checks at the end).
  task check_fatal(string what, int idx);
    bit [31:0] v;
    for (int i = 0; i < 400; i++) begin
      rd(REG_STATUS, v);
      if (v[2]) break;
      repeat (40) @(posedge env.apb_vif.pclk);
    end
    if (!v[2]) ri_log::error($sformatf("%s: STATUS %08h, FATAL never set", what, v));
    repeat (10) @(posedge env.axi_vif.clk);
    if (!env.irqm.level(2)) ri_log::error({what, ": o_irq_fatal not high"});
    repeat (2000) @(posedge env.axi_vif.clk);
    rd(REG_RING_CONS, v);
    if (v[15:0] != 16'(idx))
      ri_log::error($sformatf("%s: RING_CONS %0d after the fatal error, model expects %0d",
                              what, v[15:0], idx));
    env.sb.expect_fatal = 1;
  endtask

  // The compute command: INT8 1x1 convolution with residual and activation table; with
  // +WT, INT4 weights with G = 32 (BF16 activations with a16: the input pitches in
  // two-byte elements).
  function ri_layer compute_layer();
    ri_layer l = (WBY == 32) ? conv1x1(4, 4, 64, 16) : conv1x1(2, 2, 16, 8);
    l.residual_en = 1;
    l.act = ACT_PWL;
    if (wts != "") begin
      l.wt_int4 = 1;
      l.wt_gsel = 0;
      l.dtype = (wts == "a16") ? DT_BF16 : DT_INT8;
      if (l.dtype == DT_BF16) begin
        l.in_pix_pitch = 2 * l.cp();
        l.in_row_pitch = l.in_pix_pitch * l.in_w;
      end
    end
    return l;
  endfunction

  virtual task body();
    ri_layer l;
    bit [DESC_BITS-1:0] cmp;
    int ra;
    int rb;
    int nb = (WBY == 32) ? 2048 : 512;
    bit ctrl = (field == "ctrl");
    int pol = (pol_arg == "poison") ? 0 : (1 << POL_FIFO_DATA);
    bit [31:0] v;
    if (field != "ctrl" && field != "data") ri_log::error({"unknown +FIELD=", field});
    if (wts != "" && wts != "a8" && wts != "a16") ri_log::error({"unknown +WT=", wts});
    if (pol_arg != "abort" && pol_arg != "poison") ri_log::error({"unknown +POL=", pol_arg});
    parse_ids(ids_arg);
    foreach (ids[i]) begin
      ri_fifo_par::out_s o = ri_fifo_par::outcome(ids[i], ctrl, pol);
      if (ids[i] >= FIFO_IDS) ri_log::error($sformatf("+IDS: %0d names no storage", ids[i]));
      if (o.outcome == ri_fifo_par::O_FATAL && i != ids.size() - 1)
        ri_log::error($sformatf("+IDS: fatal ID %0d is not the last of the run", ids[i]));
    end
    l = queue_feat(compute_layer(), ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_SIGMOID, 0);
    if (wts != "" && !l.wt_int4) ri_log::error("+WT: the compute command has no INT4 weights");
    cmp = pending.pop_back();
    void'(pending_irq.pop_back());
    ra = spm_region(nb);
    rb = spm_alloc(nb);
    submit();
    wait_done();
    set_policy(pol);
    env.apb.wr(REG_IRQ_ENABLE, 32'((1 << IRQ_DONE) | (1 << IRQ_FATAL)));
    foreach (ids[n]) begin
      int                id = ids[n];
      ri_fifo_par::out_s o = ri_fifo_par::outcome(id, ctrl, policy);
      int                idx;
      int                nab = 0;
      string             what;
      ri_layer           c = new();
      what = $sformatf("FIFO %0d %s (field %0d, %s %s)", id, field, o.field,
                       ri_fifo_par::wname(o.writer), ri_fifo_par::oname(o.outcome));
      c.from_bits(cmp);
      c.tag = tag_next++;
      clear_first();
      // CMD_ERR and FATAL cleared (DONE stays: the end-of-test check reads it)
      irq_clear(32'((1 << IRQ_CMD_ERR) | (1 << IRQ_FATAL)));
      arm_fifo(id, ctrl);
      rd(REG_INJ_CTRL, v);
      if (!v[INJ_ARM]) ri_log::error($sformatf("%s: INJ_CTRL %08h, the shot did not arm", what, v));
      idx = next_idx();
      add(c.to_bits());
      void'(store_from(ra, nb));
      void'(load_to(rb, nb));
      submit();
      ri_log::info({what, ": expected"});
      if (env.model.fatal) begin
        if (env.model.axi_w_stuck) allow_outstanding = 1;
        check_fatal(what, env.model.cons);
        check_armed(what);
        check_log(what);
        check_irq_status(what);
        // the records before the model's consumer index were written
        for (int j = 0; j < ((env.model.cons - idx) & 16'hFFFF); j++)
          check_model_rec(what, idx + j);
        break;
      end
      wait_done();
      check_armed(what);
      env.apb.wr(REG_INJ_CTRL, 32'(INJ_TGT_FIFO));
      env.model.inject_fifo_off();
      repeat (20) @(posedge env.axi_vif.clk);
      for (int j = 0; j < 3; j++) begin
        cpl_rec_t r;
        if (written_rec(env.model.exp_cpl[rec_k(idx + j)].cmd, r) && r.status == CPL_ABORTED)
          nab++;
        check_model_rec(what, idx + j);
      end
      ri_log::info($sformatf("%s: %0d of 3 records aborted", what, nab));
      check_log(what);
      check_irq_status(what);
    end
    // bytes of stores whose poison a data-field error left open: values against the model
    void'(pois_dc_check("FIFO data-field errors"));
  endtask
endclass
