// ri_test_err_wr_bus: write SLVERR and DECERR at the top level (command errors). The
// model predicts the records (from the B rules and its burst split), the first-error
// capture and the interrupt status; the test checks that each prediction is the case it
// provokes (status, class, capture class and source) and compares the block with it.
// 1. A store whose second burst's B answers SLVERR, then one whose first burst's B
//    answers DECERR: each aborts (record ABORTED, class WR_BUS, err_addr the burst
//    address, info[7:4] the store ID, info[1:0] the BRESP); the store's external bytes
//    are undefined; a following store completes OK (recovery of the next command).
// 2. A completion-record write answered with SLVERR: logged only (first-error capture:
//    WR_BUS from the command processor at the record address); the consumer index still
//    advances and the next command runs.
class ri_test_err_wr_bus extends ri_test_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    int n = (WBY == 32) ? 8192 : 1024;
    int ra;
    int idx;
    longint e1;
    longint e2;
    ra = spm_region(n);
    submit();
    wait_done();
    // ---- 1. store B errors
    for (int i = 0; i < 2; i++) begin
      bit [1:0] resp = (i == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      int nth = (i == 0) ? 1 : 0;
      longint ba;
      clear_first();
      idx = next_idx();
      e1 = store_from(ra, n);
      ba = e1 + nth * 16 * WBY;  // 4 KiB aligned start: 16-beat bursts
      void'(env.errs.add_wr_rule(AXI_ID_STORE, e1, e1 + n - 1, nth, resp, 0));
      e2 = store_from(ra + 64, n - 64);
      submit();
      wait_done();
      check_case("store B error", idx, CPL_ABORTED, ERR_WR_BUS);
      check_log_case("store B error", ERR_WR_BUS, SRC_DMA);
    end
    // ---- 2. completion-record B error: logged, not an abort
    clear_first();
    idx = next_idx();
    void'(env.errs.add_wr_rule(AXI_ID_CPL, slot(idx), slot(idx) + 31, 0, AXI_RESP_SLVERR, 0));
    void'(store_from(ra, 512));
    void'(store_from(ra + 512, 512));
    submit();
    wait_done();
    check_case("record B error", idx, CPL_OK, ERR_NONE);
    check_log_case("record B error", ERR_WR_BUS, SRC_CP);
    check_irq_status("write errors");
  endtask
endclass
