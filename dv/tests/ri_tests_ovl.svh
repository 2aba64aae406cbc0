// Factory of the command-overlap abort tests: maps a +TEST name to its class, or null when
// the name is not one of them. Included in ri_tests_pkg after the error-path tests (the
// class extends ri_test_err_base).
//
// ri_test_ovl_abort: aborts with two commands in flight (compute dataflow chapter, Command
// overlap, Errors; errors chapter, Two commands in flight). Two independent resident 1x1
// INT8 convolutions A and B (wait_prev = 0 on B) are loaded first, then submitted together.
//   +PART=sw (overlap_sw_abort_v/_s): once STATUS shows B executing, CTRL.SW_ABORT is
//     written. The model is told the abort meets both commands in flight (sw_abort_two)
//     and predicts both records ABORTED with class SW_ABORT, A's first (ring order), the
//     first error SW_ABORT from the command processor; one flush pulse. The race is
//     checked: the abort pulse reached the core before A's record was handed over (both
//     commands in flight). A clean pair afterwards runs exactly as the model predicts.
//   +PART=defer (overlap_defer_abort_v/_s): B's weight image has the tile field of pointer
//     0 above its tile count, so B's base-table load reports FORMAT (PTR_BOUND) while A
//     drains. A completes exactly (record OK, outputs against the model), then B's record
//     is ABORTED with class FORMAT and the decoder chapter's info and address (records and
//     capture against the model, which must predict that info and address); no flush
//     before A's record, one after it. The race is checked: B's FORMAT report came before
//     A's record was handed over.
class ri_test_ovl_abort extends ri_test_err_base;
  string part = "sw";
  bit    bad_next;  // corrupt() applies the pointer-bound error to the next layer

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("PART=%s", part));
  endfunction

  static function void wr32(ref byte unsigned img[], input int a, input int v);
    for (int i = 0; i < 4; i++) img[a+i] = 8'(v >> (8 * i));
  endfunction

  virtual function void corrupt(ri_layer l, ref byte unsigned img[], input int tiles);
    if (!bad_next) return;
    wr32(img, 0, tiles + 1);
    bad_next = 0;
  endfunction

  // Several pixel groups of 64 output channels: the later command starts while the
  // post-processor drains the earlier one's last banks for about a hundred cycles.
  function ri_layer shape();
    if (WBY == 32) return conv1x1(8, 8, 64, 64);
    return conv1x1(4, 8, 16, 64);
  endfunction

  // Queues the loads of a and b, runs them, and returns the two compute descriptors.
  task load_pair(bit bad_b, output ri_layer a, output ri_layer b,
                 output bit [DESC_BITS-1:0] da, output bit [DESC_BITS-1:0] db);
    a = queue_layer_x(shape(), ri_gen_wmat::SP_RAND50, 0);
    da = pending.pop_back();
    void'(pending_irq.pop_back());
    b = shape();
    b.wait_prev = 0;
    bad_next = bad_b;
    b = queue_layer_x(b, bad_b ? ri_gen_wmat::SP_DENSE : ri_gen_wmat::SP_RAND50, 0);
    db = pending.pop_back();
    void'(pending_irq.pop_back());
    submit();
    wait_done();
  endtask

  // First software-abort pulse in the core from cycle t0 on, or -1.
  function longint sw_abort_after(longint t0);
    foreach (env.prb.sw_abort_t[i]) begin
      if (env.prb.sw_abort_t[i] >= t0) return env.prb.sw_abort_t[i];
    end
    return -1;
  endfunction

  task part_sw();
    ri_layer a;
    ri_layer b;
    bit [DESC_BITS-1:0] da;
    bit [DESC_BITS-1:0] db;
    int ia;
    int ib;
    longint t0;
    longint t_sw;
    longint t_ra;
    longint t_rb;
    load_pair(0, a, b, da, db);
    clear_first();
    ia = next_idx();
    add(da);
    ib = next_idx();
    add(db);
    t0 = env.cycle();
    env.model.sw_abort_two(ia, ib);
    submit();
    wait_exec(b.tag);
    env.apb.wr(REG_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_SW_ABORT)));
    wait_done();
    t_sw = sw_abort_after(t0);
    t_ra = env.prb.rec_time(a.tag, t0);
    t_rb = env.prb.rec_time(b.tag, t0);
    ri_log::info($sformatf("overlap sw abort: abort pulse %0d, records %0d (A) %0d (B)", t_sw,
                           t_ra, t_rb));
    if (t_sw < 0) ri_log::error("overlap sw abort: no software-abort pulse seen in the core");
    else if (t_ra >= 0 && t_ra < t_sw)
      ri_log::error($sformatf({"overlap sw abort: race not seen: the first command's record ",
                               "(%0d) was handed over before the abort (%0d)"}, t_ra, t_sw));
    if (t_ra < 0 || t_rb < 0 || t_rb <= t_ra)
      ri_log::error($sformatf("overlap sw abort: records at %0d (A) and %0d (B), not in order",
                              t_ra, t_rb));
    check_case("overlap sw abort, first command", ia, CPL_ABORTED, ERR_SW_ABORT);
    check_case("overlap sw abort, second command", ib, CPL_ABORTED, ERR_SW_ABORT);
    // the abort came with B dispatched: its report carries B's tag
    if (t_sw >= 0) env.model.reps_tag(ia, b.tag);
    check_log_case("overlap sw abort", ERR_SW_ABORT, SRC_CP);
    if (env.prb.n_flush(t0, env.cycle()) != 1)
      ri_log::error($sformatf("overlap sw abort: %0d flush pulses, expected 1",
                              env.prb.n_flush(t0, env.cycle())));
  endtask

  task part_defer();
    ri_layer a;
    ri_layer b;
    bit [DESC_BITS-1:0] da;
    bit [DESC_BITS-1:0] db;
    int ia;
    int ib;
    longint t0;
    longint t_ra;
    longint t_rb;
    longint t_fmt;
    bit [31:0] info;
    longint addr;
    ri_probe_mon::err_s fe[$];
    load_pair(1, a, b, da, db);
    clear_first();
    ia = next_idx();
    add(da);
    ib = next_idx();
    add(db);
    store_blob(a.out_base, a.out_h * a.out_row_pitch);
    t0 = env.cycle();
    submit();
    info = {16'd0, 12'd0, 4'(FMT_PTR_BOUND)};
    addr = b.wt_base;
    // the model runs A, then B: B's FORMAT abort of the errors chapter's deferred case
    begin
      ri_exp_cpl_s e = env.model.exp_cpl[rec_k(ib)];
      if (!e.check_detail || e.rec.err_info != info || {e.rec.err_addr_hi, e.rec.err_addr_lo} !=
          40'(addr))
        ri_log::error($sformatf("overlap deferred abort: the model predicts B info %08h %s",
                                e.rec.err_info, "and address, not the pointer-bound error"));
    end
    wait_done();
    t_ra = env.prb.rec_time(a.tag, t0);
    t_rb = env.prb.rec_time(b.tag, t0);
    env.prb.find_errs(ERR_FORMAT, t0, fe);
    t_fmt = (fe.size() != 0) ? fe[0].t : -1;
    ri_log::info($sformatf("overlap deferred abort: FORMAT %0d, records %0d (A) %0d (B)", t_fmt,
                           t_ra, t_rb));
    if (t_fmt < 0) ri_log::error("overlap deferred abort: no FORMAT report seen");
    else if (t_ra >= 0 && t_fmt >= t_ra)
      ri_log::error($sformatf({"overlap deferred abort: race not seen: the FORMAT report ",
                               "(%0d) came after the first command's record (%0d)"}, t_fmt,
                              t_ra));
    if (t_ra < 0 || t_rb < 0 || t_rb <= t_ra)
      ri_log::error($sformatf("overlap deferred abort: records at %0d (A) and %0d (B), %s",
                              t_ra, t_rb, "not in order"));
    else begin
      if (env.prb.n_flush(t0, t_ra) != 0)
        ri_log::error("overlap deferred abort: a flush before the first command's record");
      if (env.prb.n_flush(t_ra, t_rb) != 1)
        ri_log::error($sformatf("overlap deferred abort: %0d flush pulses between the records",
                                env.prb.n_flush(t_ra, t_rb)));
    end
    check_case("overlap deferred abort, first command", ia, CPL_OK, -1);
    check_case("overlap deferred abort, second command", ib, CPL_ABORTED, ERR_FORMAT);
    check_log_case("overlap deferred abort", ERR_FORMAT, SRC_WSD);
  endtask

  // A clean pair in a fresh part of the scratchpad, stored and checked by the model.
  task run_clean();
    ri_layer a;
    ri_layer b;
    bit [DESC_BITS-1:0] da;
    bit [DESC_BITS-1:0] db;
    spm_next = (spm_next + 4095) / 4096 * 4096;
    load_pair(0, a, b, da, db);
    add(da);
    add(db);
    store_blob(a.out_base, a.out_h * a.out_row_pitch);
    store_blob(b.out_base, b.out_h * b.out_row_pitch);
    submit();
    wait_done();
  endtask

  virtual task body();
    case (part)
      "sw":    part_sw();
      "defer": part_defer();
      default: ri_log::error({"unknown +PART=", part});
    endcase
    run_clean();
  endtask
endclass

function automatic ri_test_base make_ovl_test(string name, ri_env e);
  ri_test_ovl_abort t_ovl_abort;
  case (name)
    "ovl_abort": begin
      t_ovl_abort = new(e, name);
      return t_ovl_abort;
    end
    default: return null;
  endcase
endfunction
