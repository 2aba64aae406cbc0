// ri_test_err_rd_bus: read SLVERR and DECERR at the top level. The model predicts every
// record, the first-error capture and the interrupt status from the fault map and the
// policy; the test checks that the model's prediction is the case it provokes (status,
// class, capture class and source) and compares the block with the model.
// 1. Default policy: a load meets SLVERR on one beat, another DECERR on one beat: both
//    complete POISONED with class RD_BUS (model), the stores carry the poison out on
//    WPOISON; the first-error capture holds the first one (source DMA, beat address,
//    RRESP in info[1:0], the burst's load ID in info[7:4]).
// 2. ERR_POLICY.RD_BUS set: a load meeting SLVERR, then one meeting DECERR, each abort:
//    record ABORTED, class RD_BUS, err_addr the beat address, info[1:0] the RRESP and
//    info[7:4] the load ID of the beat's burst (the model: bursts of a task alternate
//    from LOAD0); a following store of an untouched region completes OK.
// 3. Descriptor fetch errors: a ring slot answering SLVERR, later one answering DECERR:
//    each descriptor is rejected (ABORTED, class RD_BUS, tag 0, err_addr the descriptor
//    address, whatever the policy) and the next command runs.
class ri_test_err_rd_bus extends ri_test_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  // One beat of a fresh source of n bytes answers resp; returns the beat address.
  function longint bad_load(int a, int n, bit [1:0] resp, int beat, output longint ea);
    longint ba;
    ea = load_to(a, n);
    ba = (ea & ~longint'(WBY - 1)) + beat * WBY;
    env.errs.add_rd(ba, ba, resp, 0);
    return ba;
  endfunction

  virtual task body();
    int n = (WBY == 32) ? 4096 : 1024;
    int ra;
    int rb;
    int rc;
    int rd_;
    int idx;
    longint ea;
    longint b1;
    longint b2;
    longint b3;
    longint b4;
    ra = spm_region(n);
    rb = spm_region(n);
    rc = spm_region(n);
    rd_ = spm_region(n);
    submit();
    wait_done();
    // ---- 1. default policy: poison and continue
    clear_first();
    idx = next_idx();
    b1 = bad_load(ra, n, AXI_RESP_SLVERR, 37, ea);
    b2 = bad_load(rb, n, AXI_RESP_DECERR, 70, ea);
    void'(store_from(ra, n));
    void'(store_from(rb, n));
    submit();
    wait_done();
    check_case("SLVERR, default policy", idx, CPL_POISONED, ERR_RD_BUS);
    check_case("DECERR, default policy", idx + 1, CPL_POISONED, ERR_RD_BUS);
    check_log_case("SLVERR, default policy", ERR_RD_BUS, SRC_DMA);
    // ---- 2. policy: abort
    set_policy(1 << 0);
    clear_first();
    idx = next_idx();
    b3 = bad_load(rc, n, AXI_RESP_SLVERR, 50, ea);
    b4 = bad_load(rd_, n, AXI_RESP_DECERR, 3, ea);
    void'(store_from(ra, n));
    submit();
    wait_done();
    check_case("SLVERR, abort policy", idx, CPL_ABORTED, ERR_RD_BUS);
    check_case("DECERR, abort policy", idx + 1, CPL_ABORTED, ERR_RD_BUS);
    check_log_case("SLVERR, abort policy", ERR_RD_BUS, SRC_DMA);
    // ---- 3. descriptor fetch errors (policy still set: rejection does not depend on it)
    for (int i = 0; i < 2; i++) begin
      longint da;
      clear_first();
      idx = next_idx();
      da = ring_base + 64 * (idx & ((1 << ring_log2) - 1));
      env.errs.add_rd(da + 8 * i, da + 8 * i, (i == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR, 0);
      void'(store_from(ra, 256));  // its descriptor is unreadable
      void'(store_from(ra, 256));  // runs
      submit();
      wait_done();
      env.errs.rd.pop_back();
      check_case("descriptor fetch error", idx, CPL_ABORTED, ERR_RD_BUS);
      check_log_case("descriptor fetch error", ERR_RD_BUS, SRC_CP);
    end
    check_irq_status("read errors");
  endtask
endclass
