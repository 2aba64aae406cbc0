// ri_test_apb_ctl: testbench controls and register-access probes of the APB reset and
// clock-stop tests, shared with ri_tb_top through static members. The top's core clock
// generator toggles every core_half_ps picoseconds and holds the clock low while
// core_stop is set (a stop takes effect at the next falling edge). The top counts, on each
// core clock edge, the accesses the core side of the request CDC hands to the register
// file (n_req_take) and the responses the register file hands to the response CDC
// (n_rsp_give); the tests use them only to time an APB reset or a clock stop and to
// classify where the access was at that moment, never as expected values. probes is set
// by the top when the counters are connected (not on a gate-level netlist). With them the
// top also watches the register block's two link-reset triggers (the APB reset and the
// core reset as APB-domain levels): n_lnk_both counts the APB edges at which both turn
// low together, lnk_both_state names the APB-side link state at the first such edge after
// a test cleared n_lnk_both, and lnk_both_echoed whether the core side's echo of that
// state had arrived (classification of the overlapping-reset test only).
class ri_test_apb_ctl;
  static int unsigned core_half_ps = 1250;  // 400 MHz
  static bit          core_stop;
  static bit          probes;
  static int          n_req_take;
  static int          n_rsp_give;
  static int          n_lnk_both;
  static string       lnk_both_state;
  static bit          lnk_both_echoed;

  // Waits until the core clock is held low after a stop request.
  static task stop_core_clock();
    core_stop = 1'b1;
    #(4 * core_half_ps);
  endtask

  static task start_core_clock();
    core_stop = 1'b0;
  endtask
endclass
