// ri_test_spmerr_burst: a burst of uncorrectable scratchpad words under read-modify-write
// traffic, more reports than the report merge takes per cycle (scratchpad chapter, Error
// reports: one report per cycle leaves the unit; a bank holds its reads while its error
// queue, SPM_RD_LAT + 1 = 4 entries, lacks room, so no report is lost).
// Set-up: region S (the first NS words, where the scrubber starts after reset) and region
// R (NR words further up) are loaded with the scratchpad injection on every write (two
// data bits of sub-word 0 flipped), the words between them with clean data. Then a DMA
// load writes rows of one word's bytes at byte 2 of every other R word (+SPAN=1, the
// default: each row ends in the next word, so both words take a partial sub-word 0) or 4
// bytes at byte 2 of every R word (+SPAN=0): every write is a read-modify-write on an
// uncorrectable sub-word. The scrubber (interval 1) is enabled while the load runs, so it
// reads the S words back to back in every bank the load leaves free. The bus is ideal
// (+IDEAL=1, the default: no latency or backpressure beyond the agent's minimum), so the
// load's writes come as fast as the DMA engine issues them.
// Checked:
//  * every report: each R word reported once from SPM with requester DMA_WR in
//    info[19:16], each S word the scrubber read (probe of its grants) reported once from
//    SCRUB with requester 8, and no other report (probe of the unit reports);
//  * the load's record POISONED with class SPM_UE and requester DMA_WR in err_info (the
//    errors chapter: a write's uncorrectable read half is a data error of its command;
//    the model predicts every other field), the first-error capture SPM_UE with MULTI;
//  * a store of R: the written bytes exact, sub-word 0 of every word with WPOISON;
//  * the race: from the probed grant cycles and report cycles the test rebuilds each
//    bank's error-queue fill (a report is queued from its read's grant + 4 to the cycle
//    before it is on the unit's report output) and requires a bank queue full (4) at
//    least once; more than 2 queued reports in one bank is what the earlier 2-entry queue
//    could not hold.
class ri_test_spmerr_burst extends ri_test_err_base;
  localparam int unsigned ERRQ_DEPTH = 4;  // scratchpad chapter, Error reports
  localparam int unsigned PORT_DMA_WR = 1;  // SPM_P_DMA_WR
  localparam int unsigned PORT_SCRUB = 8;  // SPM_P_SCRUB

  bit span   = 1;
  bit ideal  = 1;
  int nr_arg = 0;  // +NR: words of region R, even (0: the configuration's default)
  int slim   = -1;  // +SLIM: STARVE_LIMIT during the burst (-1: its reset value)

  function new(ri_env e, string n);
    int v;
    super.new(e, n);
    max_cycles = 2000000;
    if ($value$plusargs("SPAN=%d", v)) span = (v != 0);
    if ($value$plusargs("IDEAL=%d", v)) ideal = (v != 0);
    if (ideal) random_bus = 0;
    void'($value$plusargs("NR=%d", nr_arg));
    void'($value$plusargs("SLIM=%d", slim));
  endfunction

  // Loads n words at a with the scratchpad injection on every write (sub-word 0 of each
  // word gets the two flipped data bits).
  task plant_all(int a, int n);
    bit [31:0] v;
    arm(INJ_TGT_SPM, 73'h3, 1);
    void'(load_to(a, n * WBY));
    submit();
    wait_done();
    env.apb.wr(REG_INJ_CTRL, 32'h0);
    rd(REG_INJ_CTRL, v);
    if (v[INJ_ARM]) ri_log::error($sformatf("INJ_CTRL %08h: injection still armed", v));
  endtask

  virtual task body();
    int ns = (WBY == 32) ? 2048 : 1024;  // S words
    int nr = (WBY == 32) ? 256 : 128;  // R words
    int gap = (WBY == 32) ? 4096 : 2048;  // clean words between S and R
    int sa;
    int ra;
    int ca;
    int idx;
    int k;
    longint ea;
    longint t_load;
    ri_dma_op op;
    ri_probe_mon::err_s reps[$];
    longint grant_t[int];  // word -> grant cycle of its reporting read
    int src_of[int];  // word -> expected source (SRC_SPM / SRC_SCRUB)
    int seen[int];
    int max_occ;
    int n_full;
    int n_over2;
    bit [31:0] v;
    if (ideal) env.acfg.ideal();
    if (nr_arg > 0) nr = nr_arg & ~1;
    spm_next = 0;
    sa       = spm_alloc(ns * WBY);
    ca       = spm_alloc(gap * WBY);
    ra       = spm_alloc(nr * WBY);
    if (sa != 0) ri_log::error("region S must start at word 0, where the scrubber starts");
    // 1. clean words between S and R, then the two planted regions
    void'(load_to(ca, gap * WBY));
    submit();
    wait_done();
    plant_all(sa, ns);
    plant_all(ra, nr);
    clear_first();
    // 2. the read-modify-write load, the scrubber enabled when it starts
    env.prb.clear();
    env.prb.log_dense = 1;
    op                = new();
    op.dir            = 0;
    op.ext_addr       = ext_alloc(nr * WBY + 64);
    begin
      byte unsigned b[];
      b = new[nr * WBY];
      foreach (b[i]) b[i] = 8'($urandom);
      env.put_ext(op.ext_addr, b);
    end
    op.spm_addr       = ra + 2;
    op.row_bytes      = span ? WBY : 4;
    op.rows           = span ? nr / 2 : nr;
    op.ext_row_stride = op.row_bytes;
    op.spm_row_stride = span ? 2 * WBY : WBY;
    idx               = next_idx();
    if (slim >= 0) env.apb.wr(REG_STARVE_LIMIT, 32'(slim));
    add_dma(op);
    submit();
    k = rec_k(idx);
    set_rec(k, CPL_POISONED, ERR_SPM_UE, 0, 0, 0);
    env.sb.pc_loose[env.model.exp_cpl[k].cmd] = 1;
    v                                         = '0;
    for (int i = 0; i < 1000 && !v[0]; i++) env.apb.rd(REG_STATUS, v);
    env.apb.wr(REG_SCRUB_INTV, 32'h1);
    env.apb.wr(REG_SCRUB_CTRL, 32'h1);
    t_load = env.cycle();
    wait_done();
    env.apb.wr(REG_SCRUB_CTRL, 32'h0);
    repeat (200) @(posedge env.axi_vif.clk);
    env.prb.log_dense = 0;
    // 3. expected reports: R words at their DMA write, S words at their first scrub read
    foreach (env.prb.dma_wr[i]) begin
      int w = env.prb.dma_wr[i].addr;
      if (w >= ra / WBY && w < ra / WBY + nr && !grant_t.exists(w)) begin
        grant_t[w] = env.prb.dma_wr[i].t;
        src_of[w]  = SRC_SPM;
      end
    end
    foreach (env.prb.scrub[i]) begin
      int w = env.prb.scrub[i].addr;
      if (w >= ra / WBY) ri_log::error($sformatf("scrubber reached word %0d of region R", w));
      if (w < ns && !grant_t.exists(w)) begin
        grant_t[w] = env.prb.scrub[i].t;
        src_of[w]  = SRC_SCRUB;
      end
    end
    if (grant_t.num() < nr + 1)
      ri_log::error(
          $sformatf(
          "%0d reporting reads seen, fewer than the %0d writes and a scrub", grant_t.num(), nr));
    // 4. every report against the expectation
    env.prb.find_errs(-1, 0, reps);
    foreach (reps[i]) begin
      int w = int'(reps[i].addr) / WBY;
      int port = int'(reps[i].info[19:16]);
      if (reps[i].idx != ERRI_SPM) begin
        ri_log::error($sformatf(
                      "unexpected report from unit %0d class %0d", reps[i].idx, reps[i].cls));
        continue;
      end
      if (reps[i].cls != ERR_SPM_UE || !src_of.exists(w) || seen.exists(w)) begin
        ri_log::error($sformatf(
                      "report class %0d source %0d at word %0d: %s",
                      reps[i].cls,
                      reps[i].src,
                      w,
                      seen.exists(
                          w
                      ) ? "reported twice" : "not a reporting read"
                      ));
        continue;
      end
      seen[w] = int'(reps[i].t);
      if (reps[i].src != src_of[w] || port != ((src_of[w] == SRC_SPM) ? PORT_DMA_WR : PORT_SCRUB))
        ri_log::error($sformatf(
                      "word %0d: report source %0d requester %0d, expected %0d %0d",
                      w,
                      reps[i].src,
                      port,
                      src_of[w],
                      (src_of[w] == SRC_SPM) ? PORT_DMA_WR : PORT_SCRUB
                      ));
      if (reps[i].t < grant_t[w] + 5)
        ri_log::error($sformatf(
                      "word %0d reported at %0d, its read granted at %0d", w, reps[i].t, grant_t[w]
                      ));
    end
    foreach (grant_t[w])
      if (!seen.exists(w))
        ri_log::error($sformatf(
                      "word %0d (%s, read at %0d) never reported: a lost report",
                      w,
                      (src_of[w] == SRC_SPM) ? "DMA_WR" : "scrubber",
                      grant_t[w]
                      ));
    ri_log::info($sformatf(
                 "%0d reports: %0d read-modify-writes, %0d scrubber reads; load from %0d",
                 reps.size(),
                 nr,
                 grant_t.num() - nr,
                 t_load
                 ));
    // 5. error-queue fill per bank rebuilt from the grant and report cycles
    max_occ = 0;
    n_full  = 0;
    n_over2 = 0;
    for (int b = 0; b < CFG.SPM_BANKS; b++) begin
      int delta   [longint];
      int occ = 0;
      foreach (seen[w]) begin
        if (w % CFG.SPM_BANKS != b) continue;
        if (!delta.exists(grant_t[w] + 4)) delta[grant_t[w]+4] = 0;
        if (!delta.exists(longint'(seen[w]))) delta[longint'(seen[w])] = 0;
        delta[grant_t[w]+4]++;
        delta[longint'(seen[w])]--;
      end
      foreach (delta[t]) begin
        occ += delta[t];
        if (occ > max_occ) max_occ = occ;
        if (occ >= ERRQ_DEPTH) n_full++;
        if (occ > 2) n_over2++;
        if (occ > ERRQ_DEPTH)
          ri_log::error($sformatf(
                        "bank %0d holds %0d reports at cycle %0d, above the depth", b, occ, t));
      end
    end
    $display("PROBE spmerr_burst max_queued=%0d full_events=%0d above2_events=%0d depth=%0d",
             max_occ, n_full, n_over2, ERRQ_DEPTH);
    if (n_full == 0)
      ri_log::error($sformatf(
                    "race not seen: no bank error queue was full (most queued %0d)", max_occ));
    // 6. the record and the capture
    check_rec("read-modify-write burst", idx, CPL_POISONED, ERR_SPM_UE, 0, 0, 32'h000F_0000,
              32'(PORT_DMA_WR) << 16);
    rd(REG_ERR_FIRST0, v);
    if (!v[0] || v[11:8] != ERR_SPM_UE || !v[1])
      ri_log::error($sformatf("ERR_FIRST0 %08h: expected SPM_UE with MULTI", v));
    // 7. the written bytes exact, sub-word 0 poisoned
    for (int w = 0; w < nr; w++) for (int i = 0; i < 8; i++) env.model.spm_pois[ra+w*WBY+i] = 1;
    ea = store_from(ra, nr * WBY);
    submit();
    // bytes of sub-word 0 the load did not write hold the data as stored (flipped bits)
    for (int w = 0; w < nr; w++)
      for (int i = 0; i < 8; i++)
        if (span ? ((w % 2 == 0) ? (i < 2) : (i >= 2)) : (i < 2 || i >= 6))
          env.model.exp_dontcare[ea+w*WBY+i] = 1;
    wait_done();
  endtask
endclass
