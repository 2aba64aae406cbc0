// ri_test_err_rmw_ue: a DMA load that partly writes a scratchpad sub-word holding an
// uncorrectable error. A one-word load plants a double-bit error in sub-word 0 of a word
// (INJ target 1); a load of +LEN bytes (default 4) then starts at byte 2 of that
// sub-word, which the scratchpad read-modify-writes (LEN 4: bytes 2..5 only, the load's
// one write; a long LEN: the partial sub-word is the load's first write and more words
// follow). The scratchpad chapter (Writes and read-modify-write):
// the uncorrectable read half is reported and the merged sub-word is left poisoned. The
// errors chapter: SPM_UE is a data error, so under the default policy the load completes
// POISONED with class SPM_UE although none of the bytes it wrote came poisoned from the
// bus. Checked: the load's record (status, class), the first-error capture (SPM_UE from
// SPM at the word's address, sub-word 0), and a store of the region: the written bytes
// exact, sub-word 0 carried with WPOISON (its bytes the load did not write are not
// specified). The model is told the injection (plant) and predicts the record, the
// capture and the store; the merged sub-word's bytes the load did not write hold the data
// as stored (the uncorrectable read half, scratchpad chapter).
class ri_test_err_rmw_ue extends ri_test_err_base;
  int len = 4;

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("LEN=%d", len));
  endfunction

  virtual task body();
    int area;
    int idx;
    int k;
    longint ea;
    int n = spm_round(len + 2);
    area = spm_region(n);
    submit();
    wait_done();
    clear_first();
    plant(area, 73'h3);
    // from byte 2 of sub-word 0: a partial sub-word write first
    idx = next_idx();
    void'(load_to(area + 2, len));
    submit();
    k = rec_k(idx);
    // the write's own poison is clear: poison_count of the load is not specified
    env.sb.pc_loose[env.model.exp_cpl[k].cmd] = 1;
    wait_done();
    check_case("partial write on an uncorrectable sub-word", idx, CPL_POISONED, ERR_SPM_UE);
    check_log_case("partial write on an uncorrectable sub-word", ERR_SPM_UE, SRC_SPM);
    ea = store_from(area, n);
    submit();
    wait_done();
    check_irq_status("partial write on an uncorrectable sub-word");
  endtask
endclass
