// ri_test_scrub_ue: an uncorrectable word found by the scrubber while commands run. The
// whole scratchpad is loaded first (so the scrubber meets no undefined word), then the
// scratchpad injection flips two data bits of the next write, a one-word load at a word
// the scrubber reaches soon and no command reads. With the scrubber enabled during a run
// of DMA stores from the other half of the scratchpad, the scrubber finds that word.
// The model is told of the injection (inject_spm) and of every scrubber read the probe
// logged while the stores ran (scrub_read, in grant order) and predicts the rest: the
// scrubber reads for no command, so the stores complete exactly as predicted (status
// OK), with +POLICY=1 (ERR_POLICY.SPM_UE: abort) as with +POLICY=0; the error log holds
// one SPM_UE from source SCRUB at the planted word (requester 8, lowest sub-word 0), and
// no corrected error is counted. Checked: the scrubber read the planted word (probe), the
// first-error capture and CE_SPM against the model, the capture's tag one of the stores'
// (the model does not predict which: it depends on when the scrubber got there), and no
// fatal error. The capture is sampled into the error coverage (cg_err: class, source,
// ERR_POLICY in force, no record status).
class ri_test_scrub_ue extends ri_test_base;
  localparam int unsigned INJ_TARGET_SPM = 1;  // INJ_CTRL.TARGET: scratchpad write
  localparam int unsigned SCRUB_WORD = 150;  // planted word: reached after ~150 reads
  localparam int unsigned SCRUB_INTERVAL = 2;
  localparam int unsigned N_STORES = 8;

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    int policy = 0;
    int half = CFG.SPM_BYTES / 2;
    int st_bytes = (WBY >= 32) ? 8192 : 1024;
    int plant = SCRUB_WORD * WBY;
    int tag_lo;
    int tag_hi;
    byte unsigned init[];
    byte unsigned word[];
    ri_dma_op op;
    bit [31:0] v;
    bit [31:0] f[4];
    int n_plant = 0;
    void'($value$plusargs("POLICY=%d", policy));
    // 1. every scratchpad word defined
    init = new[CFG.SPM_BYTES];
    foreach (init[i]) init[i] = 8'($urandom);
    load_blob(spm_alloc(CFG.SPM_BYTES), init);
    submit();
    wait_done();
    // 2. plant an uncorrectable word: two data bits of the first written sub-word
    env.apb.wr(REG_ERR_POLICY, 32'(policy != 0) << 2);
    env.model.set_policy((policy != 0) ? (1 << 2) : 0);
    env.apb.wr(REG_INJ_MASK_LO, 32'h0000_0003);
    env.apb.wr(REG_INJ_MASK_HI, 32'h0);
    env.apb.wr(REG_INJ_MASK_X, 32'h0);
    env.apb.wr(REG_INJ_CTRL, 32'((1 << INJ_ARM) | INJ_TARGET_SPM));
    env.model.inject_spm(73'h3);
    word = new[WBY];
    foreach (word[i]) word[i] = 8'($urandom);
    op = new();
    op.ext_addr = ext_alloc(WBY);
    env.put_ext(op.ext_addr, word);
    op.spm_addr = plant;
    op.row_bytes = WBY;
    add_dma(op);
    submit();
    wait_done();
    env.apb.rd(REG_INJ_CTRL, v);
    if (v[INJ_ARM]) ri_log::error($sformatf("INJ_CTRL %08h: single shot still armed", v));
    // 3. stores from the upper half while the scrubber walks the lower half
    tag_lo = tag_next;
    for (int i = 0; i < N_STORES; i++) store_blob(half + i * st_bytes, st_bytes);
    tag_hi = tag_next - 1;
    submit();
    v = '0;
    for (int i = 0; i < 1000 && !v[0]; i++) env.apb.rd(REG_STATUS, v);
    if (!v[0]) ri_log::error("STATUS.BUSY never seen after the doorbell");
    env.prb.log_dense = 1;
    env.apb.wr(REG_SCRUB_INTV, 32'(SCRUB_INTERVAL));
    env.apb.wr(REG_SCRUB_CTRL, 32'h1);
    ri_log::info($sformatf("scrubber enabled at cycle %0d, planted word at %05h, policy %0d",
                           env.cycle(), plant, policy));
    wait_done();
    env.apb.wr(REG_SCRUB_CTRL, 32'h0);
    repeat (10) @(posedge env.axi_vif.clk);
    env.prb.log_dense = 0;
    // 4. the scrubber's reads, as the probe saw them, to the model
    foreach (env.prb.scrub[i]) begin
      env.model.scrub_read(env.prb.scrub[i].addr);
      if (env.prb.scrub[i].addr == SCRUB_WORD) n_plant++;
    end
    ri_log::info($sformatf("%0d scrubber reads, %0d of the planted word", env.prb.scrub.size(),
                           n_plant));
    if (n_plant == 0) ri_log::error("the scrubber never read the planted word");
    // 5. the capture names the scrubber's error; the stores were not affected
    env.apb.rd(REG_ERR_FIRST0, f[0]);
    env.apb.rd(REG_ERR_FIRST1, f[1]);
    env.apb.rd(REG_ERR_FIRST2, f[2]);
    env.apb.rd(REG_ERR_FIRST3, f[3]);
    ri_log::info($sformatf("ERR_FIRST %08h %08h %08h %08h", f[0], f[1], f[2], f[3]));
    void'(env.model.elog.check("scrubber", f[0], f[1], f[2], f[3]));
    if (f[0][0])
      env.ecov.sample_err(int'(f[0][11:8]), int'(f[0][15:12]), (policy != 0) ? 4 : 0, -1);
    if (int'(f[2][31:16]) < tag_lo || int'(f[2][31:16]) > tag_hi)
      ri_log::error($sformatf("ERR_FIRST2 %08h: expected a store tag %04h..%04h", f[2], tag_lo,
                              tag_hi));
    env.apb.rd(REG_CE_SPM, v);
    if (v != 32'(env.model.ce_spm))
      ri_log::error($sformatf("CE_SPM %0d, model expects %0d", v, env.model.ce_spm));
    env.apb.rd(REG_STATUS, v);
    if (v[2]) ri_log::error($sformatf("STATUS %08h: fatal", v));
  endtask
endclass
