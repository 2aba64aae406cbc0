// ri_test_err_inj_mid: single-shot INJ_FIFO injections armed while a command runs (errors
// chapter, Internal FIFO parity: the shot goes to the next write of the storage after the
// arm). A long DMA store (one row of 2,032 / 1,536 beats) runs; once four of its write
// bursts have left, the test arms the shot. Whether the store still writes the storage
// after the arm is the cycle-level event: the test makes it certain by the stimulus,
// hands it to the model before the doorbell (env.model.inject_fifo_mid), and checks from
// the bus that it happened (at least eight of the store's bursts left after the arm, more
// than the W buffer and the response FIFO hold, so the store pushed both after the arm).
// ERR_POLICY is clear. Cases, each against the model (record, first-error capture,
// INJ_CTRL.ARM, bytes; the interrupt status at the end):
//   22 data (W buffer lane): the store takes it: POISONED, FIFO_DATA, source DMA, info the
//     ID; one lane leaves on WPOISON, in a burst whose WLAST came after the arm (which
//     lane is a cycle-level event: the store's bytes are compared by value, and the
//     poisoned bytes found must lie after the arm);
//   22 control (W buffer strobes): the store takes it: ABORTED, FIFO_CTRL;
//   26 data (response FIFO lane): the store takes it: POISONED, FIFO_DATA, WPOISON after
//     the arm as for 22;
//   25 control (realigner job FIFO): the store wrote its only row job before the arm, so
//     it completes OK and ARM stays set; the next command that writes the storage, a load,
//     takes it: ABORTED, FIFO_CTRL.
class ri_test_err_inj_mid extends ri_test_err_base;
  int nbytes;
  int ra;
  int rb;

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  // Write bursts of the external range [ea, ea + n) whose WLAST came after cycle t.
  function int bursts_after(longint ea, int n, longint t);
    int k = 0;
    foreach (env.mon.wr_log[i]) begin
      ri_axi_wr_txn w = env.mon.wr_log[i];
      if (w.epoch == env.sb.epoch && w.addr >= ea && w.addr < ea + n && w.t_wlast > t) k++;
    end
    return k;
  endfunction

  // Bytes of [ea, ea + n) written with WPOISON: all, and those in bursts whose WLAST came
  // at or before cycle t.
  function void pois_bytes(longint ea, int n, longint t, output int npois, output int nearly);
    npois  = 0;
    nearly = 0;
    foreach (env.mon.wr_log[i]) begin
      ri_axi_wr_txn w = env.mon.wr_log[i];
      if (w.epoch != env.sb.epoch || w.addr < ea || w.addr >= ea + n) continue;
      foreach (w.pois[a])
        if (w.pois[a]) begin
          npois++;
          if (w.t_wlast <= t) nearly++;
        end
    end
  endfunction

  // One case: a store of the region with the shot (id, ctrl) armed after four of its
  // bursts left; in_cmd as handed to the model; st and cls the case it provokes.
  task one(string what, int id, bit ctrl, bit in_cmd, int st, int cls);
    longint    ea;
    longint    t_arm;
    longint    c0;
    int        idx;
    int        tag;
    int        nafter;
    bit [72:0] m = 73'(id) | (73'(ctrl) << INJ_FIFO_CTRL_BIT);
    clear_first();
    idx = next_idx();
    ea  = store_from(ra, nbytes);
    tag = tag_next - 1;
    env.model.inject_fifo_mid(idx, id, ctrl, in_cmd);
    submit();
    wait_exec(tag);
    c0 = env.cycle();
    while (bursts_after(ea, nbytes, -1) < 4 && env.cycle() - c0 < 50000)
      @(posedge env.axi_vif.clk);
    env.apb.wr(REG_INJ_CTRL, 32'(INJ_TGT_FIFO));
    arm(INJ_TGT_FIFO, m);
    t_arm = env.cycle();
    wait_done();
    nafter = bursts_after(ea, nbytes, t_arm);
    ri_log::info($sformatf("%s: armed at cycle %0d, %0d of the store's bursts left after it",
                           what, t_arm, nafter));
    if (nafter < 8 && st != CPL_ABORTED)
      ri_log::error($sformatf("%s: only %0d bursts of the store after the arm: %s", what,
                              nafter, "the store may not have written the storage after it"));
    if (st == CPL_ABORTED && in_cmd && bursts_after(ea, nbytes, -1) - nafter < 4)
      ri_log::error($sformatf("%s: fewer than four bursts before the arm", what));
    check_armed(what);
    if (in_cmd) begin
      check_case(what, idx, st, cls);
      check_log_case(what, cls, SRC_DMA);
      if (cls == ERR_FIFO_DATA) begin
        int npois;
        int nearly;
        int nst = pois_dc_check(what);
        pois_bytes(ea, nbytes, t_arm, npois, nearly);
        ri_log::info($sformatf("%s: %0d bytes stored poisoned, %0d before the arm", what, npois,
                               nearly));
        if (nst == 0 || npois == 0)
          ri_log::error({what, ": no lane left on WPOISON after the data-field error"});
        if (nearly != 0)
          ri_log::error($sformatf("%s: %0d poisoned bytes in bursts that left before the arm",
                                  what, nearly));
      end
    end else begin
      int li;
      // the store completed clean with the shot still armed; the next load takes it
      check_case({what, ", the store"}, idx, CPL_OK, ERR_NONE);
      if (!env.model.fifo_inj_armed)
        ri_log::error({what, ": the model does not keep the shot armed after the store"});
      clear_first();
      li = next_idx();
      void'(load_to(rb, nbytes));
      submit();
      wait_done();
      check_armed({what, ", the next load"});
      check_case({what, ", the next load"}, li, st, cls);
      check_log_case({what, ", the next load"}, cls, SRC_DMA);
    end
  endtask

  virtual task body();
    nbytes = (WBY == 32) ? 65024 : 12288;
    ra = spm_region(nbytes);
    rb = spm_alloc(nbytes);
    submit();
    wait_done();
    set_policy(0);
    one("W buffer data, armed mid-store", FID_DMA_STORE, 0, 1, CPL_POISONED, ERR_FIFO_DATA);
    one("W buffer control, armed mid-store", FID_DMA_STORE, 1, 1, CPL_ABORTED, ERR_FIFO_CTRL);
    one("response FIFO data, armed mid-store", FID_DMA_SRSP, 0, 1, CPL_POISONED,
        ERR_FIFO_DATA);
    one("realigner job FIFO, armed after the store's only row job", FID_DMA_RALN, 1, 0,
        CPL_ABORTED, ERR_FIFO_CTRL);
    check_irq_status("shots armed mid-command");
  endtask
endclass
