// ri_test_apb_base: common part of the APB reset and clock-stop tests. Runs one APB
// transfer in the background, timed from its setup phase (PSEL rising), and tells where
// that access is at a given moment from the register-access probes of ri_test_apb_ctl:
//   PH_PRE  the core side has not taken the access yet (request crossing to the core),
//   PH_CORE the register file has taken it and not answered (access in the core domain),
//   PH_BACK the register file has answered and PREADY has not come (response crossing),
//   PH_DONE the transfer has completed.
// Also: an APB reset pulse (PRESETn low for a number of APB cycles, asserted between
// clock edges, released after a falling APB clock edge; the APB agent abandons a transfer
// it cuts, as a manager reset with the subordinate does) and a read checked on the bus.
// Expected register values are the register chapter's (reset values, written values).
class ri_test_apb_base extends ri_test_base;
  typedef enum int {
    PH_PRE  = 0,
    PH_CORE = 1,
    PH_BACK = 2,
    PH_DONE = 3
  } phase_e;

  localparam bit [31:0] ID_RESET = 32'h5249_0100;  // registers chapter, ID
  localparam bit [31:0] STARVE_RESET = 32'h10;  // registers chapter, STARVE_LIMIT reset

  // the background transfer
  bit     [31:0] bg_rdata;
  bit            bg_slverr;
  bit            bg_cut;
  bit            bg_done;
  longint        bg_t0;  // time of its setup phase (ps)
  int            bg_take0;
  int            bg_give0;
  int            n_phase   [PH_DONE+1];

  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  static function string phase_name(phase_e p);
    case (p)
      PH_PRE:  return "request crossing to the core";
      PH_CORE: return "access in the core domain";
      PH_BACK: return "response crossing back";
      default: return "transfer completed";
    endcase
  endfunction

  // s when c is set, else the empty string
  static function string str_if(bit c, string s);
    string r = "";
    if (c) r = s;
    return r;
  endfunction

  function void need_probes();
    if (!ri_test_apb_ctl::probes)
      ri_log::error("register-access probes not connected: the race cannot be observed");
  endfunction

  // Starts a transfer in the background and returns at its setup phase.
  task start_bg(bit wr, bit [11:0] addr, bit [31:0] wdata);
    bg_done  = 1'b0;
    bg_cut   = 1'b0;
    bg_take0 = ri_test_apb_ctl::n_req_take;
    bg_give0 = ri_test_apb_ctl::n_rsp_give;
    fork
      begin
        env.apb.xfer(wr, addr, wdata, bg_rdata, bg_slverr);
        bg_cut  = env.apb.last_abandoned;
        bg_done = 1'b1;
      end
    join_none
    while (env.apb_vif.psel !== 1'b1) @(env.apb_vif.psel);
    bg_t0 = longint'($time);
  endtask

  function phase_e phase_now();
    if (bg_done) return PH_DONE;
    if (ri_test_apb_ctl::n_rsp_give != bg_give0) return PH_BACK;
    if (ri_test_apb_ctl::n_req_take != bg_take0) return PH_CORE;
    return PH_PRE;
  endfunction

  task wait_bg();
    while (!bg_done) @(posedge env.apb_vif.pclk);
  endtask

  // Returns 200 ps after the core clock edge at which the register file took the
  // background access (inside the core cycle that follows), or after limit core cycles.
  task wait_taken(int limit = 1000);
    int n = 0;
    while (ri_test_apb_ctl::n_req_take == bg_take0 && !bg_done && n++ < limit) begin
      @(posedge env.axi_vif.clk);
      #1;
    end
    if (ri_test_apb_ctl::n_req_take == bg_take0)
      ri_log::error("the register file never took the access");
    #199;
  endtask

  // PRESETn low now, held for hold APB clock edges, released after a falling edge.
  task apb_reset(int hold);
    env.apb_vif.presetn <= 1'b0;
    repeat (hold) @(posedge env.apb_vif.pclk);
    @(negedge env.apb_vif.pclk);
    env.apb_vif.presetn <= 1'b1;
  endtask

  // A read that must complete with PSLVERR low and return exp.
  task expect_rd(bit [11:0] addr, bit [31:0] exp, string ctx);
    bit [31:0] v;
    bit        e;
    env.apb.read(addr, v, e);
    if (env.apb.last_abandoned || e || v != exp)
      ri_log::error($sformatf("%s: read %03h returned %08h%s%s, expected %08h", ctx, addr, v,
                              str_if(e, " with PSLVERR"), str_if(env.apb.last_abandoned, " (cut)"),
                              exp));
  endtask

  function void report_phases(string what);
    ri_log::info($sformatf("%s: %0d %s, %0d %s, %0d %s, %0d after the transfer", what,
                           n_phase[PH_PRE], phase_name(PH_PRE), n_phase[PH_CORE],
                           phase_name(PH_CORE), n_phase[PH_BACK], phase_name(PH_BACK),
                           n_phase[PH_DONE]));
    for (int p = PH_PRE; p <= PH_BACK; p++)
      if (n_phase[p] == 0)
        ri_log::error($sformatf("%s: no APB reset asserted with the %s", what,
                                phase_name(phase_e'(p))));
  endfunction
endclass
