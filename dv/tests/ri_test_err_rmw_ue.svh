// ri_test_err_rmw_ue: a DMA load that partly writes a scratchpad sub-word holding an
// uncorrectable error. A one-word load plants a double-bit error in sub-word 0 of a word
// (INJ target 1); a 4-byte load then writes bytes 2..5 of that sub-word, which the
// scratchpad read-modify-writes. The scratchpad chapter (Writes and read-modify-write):
// the uncorrectable read half is reported and the merged sub-word is left poisoned. The
// errors chapter: SPM_UE is a data error, so under the default policy the load completes
// POISONED with class SPM_UE although none of the bytes it wrote came poisoned from the
// bus. Checked: the load's record (status, class), the first-error capture (SPM_UE from
// SPM at the word's address, sub-word 0), and a store of the word: the written bytes
// exact, the lane carried with WPOISON (the other bytes of the sub-word are not
// specified).
class ri_test_err_rmw_ue extends ri_test_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    int area;
    int idx;
    int k;
    longint ea;
    area = spm_region(4 * WBY);
    submit();
    wait_done();
    clear_first();
    plant(area, 73'h3);
    // bytes 2..5 of sub-word 0: a partial sub-word write
    idx = next_idx();
    void'(load_to(area + 2, 4));
    submit();
    k = rec_k(idx);
    set_rec(k, CPL_POISONED, ERR_SPM_UE);
    env.sb.pc_loose[env.model.exp_cpl[k].cmd] = 1;
    wait_done();
    check_rec("partial write on an uncorrectable sub-word", idx, CPL_POISONED, ERR_SPM_UE);
    check_first("partial write on an uncorrectable sub-word", ERR_SPM_UE, SRC_SPM, 1, area,
                32'hFF, 0);
    // the merged sub-word is poisoned; its bytes 0, 1, 6 and 7 are not specified
    for (int i = 0; i < 8; i++) env.model.spm_pois[area+i] = 1;
    ea = store_from(area, WBY);
    submit();
    for (int i = 0; i < 8; i++) if (i < 2 || i > 5) env.model.exp_dontcare[ea+i] = 1;
    wait_done();
  endtask
endclass
