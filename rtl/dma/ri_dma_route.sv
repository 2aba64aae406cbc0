// ri_dma_route: per-port error routing of the DMA engine's task results. Each port's
// result takes only the errors of its own path, one per cycle: read data errors,
// load-channel timeouts and the load path's parity (IDs 21, 25) for the load; write
// responses, store timeouts and the store path's parity (IDs 22, 24 to 27) for the
// store. Storage shared by both ports or by the command processor's clients (IDs 23, 28,
// 31, 32, 33) enters no result. Priority within one cycle: bus or data error, timeout,
// fatal control parity, control parity, data parity. Combinational, no state.
module ri_dma_route
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
(
    // load path: data error of a landing beat, job FIFO parity
    input  logic               i_ld_err_valid,
    input  logic [        3:0] i_ld_err_cls,
    input  logic [ AXI_AW-1:0] i_ld_err_addr,
    input  logic               i_ld_job_perr,
    // store path: write response error, realigner job FIFO parity
    input  logic               i_st_err_valid,
    input  logic [ AXI_AW-1:0] i_st_err_addr,
    input  logic               i_st_job_perr,
    // watchdog timeout
    input  logic               i_to_valid,
    input  logic [AXI_IDW-1:0] i_to_id,
    input  logic [ AXI_AW-1:0] i_to_addr,
    // FIFO parity of the paths' storage, index f = FIFO ID fid_of(f)
    input  logic [   NFID-1:0] i_par_data_err,
    input  logic [   NFID-1:0] i_par_ctrl_err,
    // first error of each port's path in this cycle
    output logic               o_ld_valid,
    output logic [        3:0] o_ld_cls,
    output logic [ AXI_AW-1:0] o_ld_addr,
    output logic               o_st_valid,
    output logic [        3:0] o_st_cls,
    output logic [ AXI_AW-1:0] o_st_addr
);

  logic to_load;  // the timeout is on a load channel ID
  logic to_store;  // the timeout is on the store ID

  assign to_load  = (i_to_id == AXI_ID_LOAD0) || (i_to_id == AXI_ID_LOAD1);
  assign to_store = (i_to_id == AXI_ID_STORE);

  // First error of one side in a cycle: {valid, class, address}.
  function automatic logic [4+AXI_AW:0] first_err(
      input logic bus_valid, input logic [3:0] bus_cls, input logic [AXI_AW-1:0] bus_addr,
      input logic to, input logic [AXI_AW-1:0] to_addr_in, input logic pfatal, input logic pctrl,
      input logic pdata);
    logic [       3:0] c;
    logic [AXI_AW-1:0] a;
    c = ERR_NONE;
    a = '0;
    if (bus_valid) begin
      c = bus_cls;
      a = bus_addr;
    end else if (to) begin
      c = ERR_TIMEOUT;
      a = to_addr_in;
    end else if (pfatal) begin
      c = ERR_CTRL_PAR;
    end else if (pctrl) begin
      c = ERR_FIFO_CTRL;
    end else if (pdata) begin
      c = ERR_FIFO_DATA;
    end
    return {bus_valid || to || pfatal || pctrl || pdata, c, a};
  endfunction

  assign {o_ld_valid, o_ld_cls, o_ld_addr} = first_err(
      i_ld_err_valid,
      i_ld_err_cls,
      i_ld_err_addr,
      i_to_valid && to_load,
      i_to_addr,
      1'b0,
      i_par_ctrl_err[FI_LOAD] || i_ld_job_perr,
      i_par_data_err[FI_LOAD]
  );
  assign {o_st_valid, o_st_cls, o_st_addr} = first_err(
      i_st_err_valid,
      ERR_WR_BUS,
      i_st_err_addr,
      i_to_valid && to_store,
      i_to_addr,
      i_par_ctrl_err[FI_BTRK],
      i_par_ctrl_err[FI_STORE] || i_par_ctrl_err[FI_ROW] || i_st_job_perr,
      i_par_data_err[FI_STORE] || i_par_data_err[FI_SRSP]
  );

  logic unused_par;
  assign unused_par = ^{
    i_par_data_err[NFID-1:FI_ROW], i_par_data_err[FI_FETCH], i_par_ctrl_err[NFID-1:FI_WORD],
    i_par_ctrl_err[FI_RALN], i_par_ctrl_err[FI_SRSP], i_par_ctrl_err[FI_FETCH]
  };

endmodule
