// ri_errlog_model: the error reports the reference model predicts, in order, and what
// they leave in the first-error capture and the interrupt status (errors chapter,
// Error reports and First-error capture; register chapter, ERR_FIRST0..3, IRQ_STATUS).
// A report is "made" when the stimulus makes it certain, and "sure" when its place in
// the order is fixed as well; reports that may or may not happen (responses of bursts
// already issued when a command aborts) are kept as neither, reports whose order against
// another is not fixed (beats of the two load IDs, a descriptor fetch running ahead of
// the executing command) as made only. The capture is predicted from the first report
// when it is sure; MULTI is predicted set when two reports are made after the clear,
// clear when exactly one report can be made, else not predicted.
class ri_errlog_model;
  ri_err_rep_s reps[$];      // reports since the last ERR_CLEAR.CAPTURE
  ri_err_rep_s all_reps[$];  // every report since the last block reset
  // IRQ_STATUS events since the last clear of each bit
  bit          ev_cmd_err;
  bit          ev_fatal;
  bit          ev_ce;

  function void report(int cls, int src, longint addr, bit [31:0] info, int cmd, int tag,
                       bit sure = 1, bit [31:0] info_dc = 0, bit addr_dc = 0,
                       bit made = 1);
    ri_err_rep_s r;
    r.cls = cls;
    r.src = src;
    r.addr = addr;
    r.info = info;
    r.info_dc = info_dc;
    r.addr_dc = addr_dc;
    r.tag = tag;
    r.sure = sure;
    r.made = made;
    r.cmd = cmd;
    reps.push_back(r);
    all_reps.push_back(r);
    if (cls inside {ERR_DQ_PARITY, ERR_CTRL_PAR, ERR_HUNG}) ev_fatal = 1;
  endfunction

  // ERR_CLEAR.CAPTURE written after every command submitted so far has completed.
  function void clear_capture();
    reps.delete();
  endfunction

  function void block_reset();
    reps.delete();
    all_reps.delete();
    ev_cmd_err = 0;
    ev_fatal = 0;
    ev_ce = 0;
  endfunction

  // Expected capture: valid (1 a report is sure to be first, 0 none can be made, -1 not
  // predicted), the first report, and multi (1 set, 0 clear, -1 not predicted).
  function void capture(output int valid, output ri_err_rep_s first, output int multi);
    int nmade = 0;
    first = '{cls: 0, src: -1, addr: 0, info: 0, info_dc: '1, addr_dc: 1, tag: -1, sure: 0,
              made: 0, cmd: -1};
    foreach (reps[i]) if (reps[i].made) nmade++;
    if (reps.size() == 0) begin
      valid = 0;
      multi = 0;
      return;
    end
    valid = reps[0].sure ? 1 : -1;
    if (reps[0].sure) first = reps[0];
    if (nmade >= 2) multi = 1;
    else if (reps.size() == 1 && nmade == 1) multi = 0;
    else multi = -1;
  endfunction

  // Compares a capture read from ERR_FIRST0..3 with the prediction; returns the number of
  // mismatches (each reported with what).
  function int check(string what, bit [31:0] f0, bit [31:0] f1, bit [31:0] f2, bit [31:0] f3);
    int          valid;
    int          multi;
    int          nbad = 0;
    ri_err_rep_s e;
    capture(valid, e, multi);
    if (valid >= 0 && f0[0] != valid[0]) begin
      ri_log::error($sformatf("%s: ERR_FIRST0 %08h, model expects VALID %0d", what, f0, valid));
      return 1;
    end
    if (valid != 1) return 0;
    if (int'(f0[11:8]) != e.cls || (e.src >= 0 && int'(f0[15:12]) != e.src)) begin
      ri_log::error($sformatf("%s: ERR_FIRST0 %08h, model expects class %0d source %0d", what,
                              f0, e.cls, e.src));
      nbad++;
    end
    if (multi >= 0 && f0[1] != multi[0]) begin
      ri_log::error($sformatf("%s: ERR_FIRST0 %08h, model expects MULTI %0d", what, f0, multi));
      nbad++;
    end
    if (!e.addr_dc && {f2[7:0], f1} != 40'(e.addr)) begin
      ri_log::error($sformatf("%s: first-error address %02h%08h, model expects %010h", what,
                              f2[7:0], f1, 40'(e.addr)));
      nbad++;
    end
    if (((f3 ^ e.info) & ~e.info_dc) != 0) begin
      ri_log::error($sformatf("%s: ERR_FIRST3 %08h, model expects %08h (don't care %08h)",
                              what, f3, e.info, e.info_dc));
      nbad++;
    end
    if (e.tag >= 0 && f2[31:16] != 16'(e.tag)) begin
      ri_log::error($sformatf("%s: ERR_FIRST2 tag %04h, model expects %04h", what, f2[31:16],
                              16'(e.tag)));
      nbad++;
    end
    return nbad;
  endfunction
endclass
