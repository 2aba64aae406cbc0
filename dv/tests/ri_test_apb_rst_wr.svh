// ri_test_apb_rst_wr (apb_rst_wr_v/_s): an APB reset alone cuts a register write.
// Rule: integration chapter, Clocks and resets, Reset: APB reset alone clears only the APB
// front end and the CDCs, register values are kept; registers chapter, Access rules: a
// write updates the bytes whose strobe is set. The specification does not say whether a
// write that an APB reset cuts before the register file executes it takes effect, so the
// register then holds its old or its new value (all four strobes are set: never a mix of
// the two); a write the register file has executed before the reset is kept (new value).
// Either way the cut write does not take effect later, and no later access is answered
// with another access's data.
// Input: CE_THRESH = C; then per point RING_BASE_LO = A (A[5:0] zero, read back as A), a
// write of RING_BASE_LO = B = A ^ 0xFFFFFFC0 (every stored bit differs) cut by PRESETn
// low for 1 to 5 APB cycles (drawn), 40 APB cycles, then reads of RING_BASE_LO, CE_THRESH,
// ID and RING_BASE_LO. First the directed point, 200 ps into the core cycle after the
// register file took the write, then a sweep over the whole access in steps of STEP_PS
// from its setup phase to its PREADY (length measured on an undisturbed write).
// Expected: every read completes with PSLVERR low; RING_BASE_LO reads A or B, B when the
// write had been executed (response handed back) before the reset, and the same value
// both times; CE_THRESH reads C, ID 0x52490100 (registers chapter); no assertion fires.
// Race check: as in ri_test_apb_rst_rd, the directed cut must find the write in the core
// domain and the sweep must cut it in each of the three phases of the access.
class ri_test_apb_rst_wr extends ri_test_apb_base;
  localparam int STEP_PS = 433;
  localparam bit [31:0] BASE_BITS = 32'hFFFF_FFC0;  // RING_BASE_LO [31:6]

  bit [31:0] ce;
  int        n_new;
  int        n_old;

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  task cut_write(longint at_ps, output phase_e ph);
    bit    [31:0] a = $urandom() & BASE_BITS;
    bit    [31:0] b = a ^ BASE_BITS;
    bit    [31:0] v;
    bit           e;
    int           hold = $urandom_range(5, 1);
    string        ctx;
    env.apb.wr(REG_RING_BASE_LO, a);
    expect_rd(REG_RING_BASE_LO, a, "before the cut write");
    start_bg(1'b1, REG_RING_BASE_LO, b);
    if (at_ps < 0) wait_taken();
    else #(at_ps);
    ph = phase_now();
    ctx = $sformatf({"write of RING_BASE_LO %08h -> %08h cut %0d ps after its setup (%s), ",
                     "reset held %0d APB cycles"}, a, b, longint'($time) - bg_t0,
                    phase_name(ph), hold);
    n_phase[ph]++;
    ri_log::info(ctx);
    apb_reset(hold);
    wait_bg();
    if (ph != PH_DONE && !bg_cut) ri_log::error({ctx, ": the write was not abandoned"});
    repeat (40) @(posedge env.apb_vif.pclk);
    env.apb.read(REG_RING_BASE_LO, v, e);
    if (env.apb.last_abandoned || e)
      ri_log::error($sformatf("%s: read of RING_BASE_LO failed (PSLVERR %0b)", ctx, e));
    else if (v != a && v != b)
      ri_log::error($sformatf("%s: RING_BASE_LO %08h is neither the old nor the new value",
                              ctx, v));
    else if (v != b && ph >= PH_BACK)
      ri_log::error($sformatf("%s: the write was executed before the reset, but RING_BASE_LO %s",
                              ctx, "kept the old value"));
    if (v == b) n_new++;
    else n_old++;
    expect_rd(REG_CE_THRESH, ce, ctx);
    expect_rd(REG_ID, ID_RESET, ctx);
    expect_rd(REG_RING_BASE_LO, v, {ctx, ", second read"});
    ri_log::info({"  RING_BASE_LO holds the ", str_if(v == b, "new"), str_if(v != b, "old"),
                  " value"});
  endtask

  virtual task body();
    phase_e ph;
    longint len;
    need_probes();
    ce = 32'($urandom_range(16'hFFFF, 2));
    env.apb.wr(REG_CE_THRESH, ce);
    cut_write(-1, ph);
    if (ph != PH_CORE)
      ri_log::error($sformatf("directed cut found the %s, not the write in the core domain",
                              phase_name(ph)));
    // length of an undisturbed write
    start_bg(1'b1, REG_RING_BASE_LO, 32'h0);
    wait_bg();
    len = longint'($time) - bg_t0;
    if (bg_cut || bg_slverr) ri_log::error("undisturbed write of RING_BASE_LO failed");
    ri_log::info($sformatf("undisturbed write: %0d ps from setup to completion", len));
    for (longint at = 0; at < len; at += STEP_PS) cut_write(at, ph);
    report_phases("APB resets during a write of RING_BASE_LO");
    ri_log::info($sformatf("cut writes: %0d took effect, %0d did not", n_new, n_old));
    // the ring base of the test's set-up, for the final checks
    env.apb.wr(REG_RING_BASE_LO, ring_base[31:0]);
  endtask
endclass
