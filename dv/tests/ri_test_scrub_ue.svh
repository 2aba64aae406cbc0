// ri_test_scrub_ue: an uncorrectable word found by the scrubber while commands run. The
// whole scratchpad is loaded first (so the scrubber meets no undefined word), then the
// scratchpad injection flips two data bits of the next write, a one-word load at a word
// the scrubber reaches soon and no command reads. With the scrubber enabled during a run
// of DMA stores from the other half of the scratchpad, the scrubber finds that word.
// The scrubber reads for no command, so the stores complete exactly as the model
// predicts (status OK), with +POLICY=1 (ERR_POLICY.SPM_UE: abort) as with +POLICY=0.
// The first-error capture holds one SPM_UE from source SCRUB at the planted word, lowest
// sub-word 0, with the tag of one of the stores; no corrected error is counted. The
// capture is sampled into the error coverage (cg_err: class, source, ERR_POLICY in force,
// no record status).
class ri_test_scrub_ue extends ri_test_base;
  localparam int unsigned INJ_TARGET_SPM = 1;  // INJ_CTRL.TARGET: scratchpad write
  localparam int unsigned SRC_CODE_SCRUB = 11;  // ERR_FIRST0[15:12]: scrubber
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
    void'($value$plusargs("POLICY=%d", policy));
    // 1. every scratchpad word defined
    init = new[CFG.SPM_BYTES];
    foreach (init[i]) init[i] = 8'($urandom);
    load_blob(spm_alloc(CFG.SPM_BYTES), init);
    submit();
    wait_done();
    // 2. plant an uncorrectable word: two data bits of the first written sub-word
    env.apb.wr(REG_ERR_POLICY, 32'(policy != 0) << 2);
    env.apb.wr(REG_INJ_MASK_LO, 32'h0000_0003);
    env.apb.wr(REG_INJ_MASK_HI, 32'h0);
    env.apb.wr(REG_INJ_MASK_X, 32'h0);
    env.apb.wr(REG_INJ_CTRL, 32'((1 << INJ_ARM) | INJ_TARGET_SPM));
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
    env.apb.wr(REG_SCRUB_INTV, 32'(SCRUB_INTERVAL));
    env.apb.wr(REG_SCRUB_CTRL, 32'h1);
    ri_log::info($sformatf("scrubber enabled at cycle %0d, planted word at %05h, policy %0d",
                           env.cycle(), plant, policy));
    wait_done();
    env.apb.wr(REG_SCRUB_CTRL, 32'h0);
    // 4. the capture names the scrubber's error; the stores were not affected
    env.apb.rd(REG_ERR_FIRST0, v);
    if (!v[0] || v[11:8] != ERR_SPM_UE || v[15:12] != SRC_CODE_SCRUB)
      ri_log::error($sformatf("ERR_FIRST0 %08h: expected a valid SPM_UE capture from SCRUB", v));
    if (v[1]) ri_log::error($sformatf("ERR_FIRST0 %08h: MULTI set, one error expected", v));
    if (v[0]) env.ecov.sample_err(int'(v[11:8]), int'(v[15:12]), (policy != 0) ? 4 : 0, -1);
    env.apb.rd(REG_ERR_FIRST1, v);
    if (v != 32'(plant))
      ri_log::error($sformatf("ERR_FIRST1 %08h: expected the planted word %08h", v, plant));
    env.apb.rd(REG_ERR_FIRST2, v);
    if (v[7:0] != 0 || int'(v[31:16]) < tag_lo || int'(v[31:16]) > tag_hi)
      ri_log::error($sformatf("ERR_FIRST2 %08h: expected a store tag %04h..%04h", v, tag_lo,
                              tag_hi));
    env.apb.rd(REG_ERR_FIRST3, v);
    if (v[7:0] != 0) ri_log::error($sformatf("ERR_FIRST3 %08h: expected sub-word 0", v));
    env.apb.rd(REG_CE_SPM, v);
    if (v != 0) ri_log::error($sformatf("CE_SPM %0d: no corrected error expected", v));
    env.apb.rd(REG_STATUS, v);
    if (v[2]) ri_log::error($sformatf("STATUS %08h: fatal", v));
  endtask
endclass
