// ri_cp_ev: event capture of one command in flight (the execution sequencer has one for
// the front command and one for the back command). Classifies the command's events of
// one cycle by the abort policy, in precedence order (lowest first): software abort, job
// FIFO parity, store result, load result, unit reports with the lowest index last, so the
// lowest index wins; o_ev is the combined event (any, aborts, data, class, detail and
// address of the winner). o_cap is i_st with that event captured: the first error's
// class, detail and address (while none is captured yet), the abort request and the
// data-error flag (a data error that does not abort). Combinational, no state.
module ri_cp_ev
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;
(
    input  logic                  i_sw,       // software abort of this command
    input  logic                  i_fifo,     // job FIFO parity error of this command
    input  logic                  i_st_v,     // store result with an error
    input  logic     [       3:0] i_st_cls,
    input  logic     [AXI_AW-1:0] i_st_addr,
    input  logic                  i_ld_v,     // load result with an error
    input  logic     [       3:0] i_ld_cls,
    input  logic     [AXI_AW-1:0] i_ld_addr,
    input  err_evt_t [ERR_IN-1:0] i_err,      // registered unit reports
    input  logic     [ERR_IN-1:0] i_sel,      // report k is this command's, with a class
    input  logic     [ POL_W-1:0] i_pol,      // abort policy of data errors
    input  cp_cst_t               i_st,       // record state of the command
    output cp_ev_t                o_ev,
    output cp_cst_t               o_cap
);

  always_comb begin
    cp_ev_t e;
    e = ev_of(i_sw, ERR_SW_ABORT, '0, '0, i_pol);
    e = ev_over(e, ev_of(i_fifo, ERR_FIFO_CTRL, '0, '0, i_pol));
    e = ev_over(e, ev_of(i_st_v, i_st_cls, '0, i_st_addr, i_pol));
    e = ev_over(e, ev_of(i_ld_v, i_ld_cls, '0, i_ld_addr, i_pol));
    for (int k = ERR_IN - 1; k >= 0; k--) begin
      e = ev_over(e, ev_of(i_sel[k], i_err[k].cls, i_err[k].info, i_err[k].addr, i_pol));
    end
    o_ev = e;
  end

  always_comb begin
    o_cap = i_st;
    if (o_ev.any && !i_st.cap_valid) begin
      o_cap.cap_valid = 1'b1;
      o_cap.cap_cls   = o_ev.cls;
      o_cap.cap_info  = o_ev.info;
      o_cap.cap_addr  = o_ev.addr;
    end
    if (o_ev.aborts) begin
      o_cap.abort_req = 1'b1;
    end
    if (o_ev.data && !o_ev.aborts) begin
      o_cap.data_err = 1'b1;
    end
  end

endmodule
