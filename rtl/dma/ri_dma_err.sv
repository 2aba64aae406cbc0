// ri_dma_err: error report queue of the DMA engine. Eleven sources, each with one pending
// slot: 0 timeouts (SRC_AXI), 1..8 FIFO parity of internal FIFOs 21..28 (one per ID), 9
// store write errors, 10 load data errors (SRC_DMA). The output register takes the pending report of
// the lowest slot per cycle, so command-class reports go before data errors. A report
// arriving while its slot is full and not leaving is dropped and o_err_lost pulses.
// Latency: a report leaves 1 cycle after its pulse when nothing of a lower slot waits.
module ri_dma_err
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // load data error of a landing beat
    input  logic                   i_ld_valid,
    input  logic     [        3:0] i_ld_cls,
    input  logic     [ AXI_AW-1:0] i_ld_addr,
    input  logic     [        1:0] i_ld_resp,
    input  logic                   i_ld_ch,
    // store write error (B response)
    input  logic                   i_st_valid,
    input  logic     [ AXI_AW-1:0] i_st_addr,
    input  logic     [        1:0] i_st_resp,
    // response watchdog
    input  logic                   i_to_valid,
    input  logic     [AXI_IDW-1:0] i_to_id,
    input  logic                   i_to_write,
    input  logic     [ AXI_AW-1:0] i_to_addr,
    // FIFO parity errors, index 0 = FIFO ID FID_LOAD
    input  logic     [   NFID-1:0] i_par_data_err,
    input  logic     [   NFID-1:0] i_par_ctrl_err,
    // reports
    output err_evt_t               o_err,
    output logic                   o_err_lost
);

  // Command-class reports go first, so a stream of load data errors (at most one per
  // cycle, always served by its own slot when nothing else waits) cannot starve them.
  // A dropped report has an earlier one of its kind in the task result and the log.
  localparam int unsigned NES = 3 + NFID;
  localparam int unsigned ES_ST = 1 + NFID;  // slot of the store write errors
  localparam int unsigned ES_LD = 2 + NFID;  // slot of the load data errors
  err_evt_t           evt_new   [NES];
  err_evt_t           evt_pend_r[NES];
  logic     [NES-1:0] evt_take;
  err_evt_t           err_r;

  always_comb begin
    evt_new[ES_LD]       = '0;
    evt_new[ES_LD].valid = i_ld_valid;
    evt_new[ES_LD].cls   = i_ld_cls;
    evt_new[ES_LD].src   = SRC_DMA;
    evt_new[ES_LD].addr  = i_ld_addr;
    evt_new[ES_LD].info  = {24'd0, i_ld_ch ? AXI_ID_LOAD1 : AXI_ID_LOAD0, 2'b00, i_ld_resp};
    evt_new[ES_ST]       = '0;
    evt_new[ES_ST].valid = i_st_valid;
    evt_new[ES_ST].cls   = ERR_WR_BUS;
    evt_new[ES_ST].src   = SRC_DMA;
    evt_new[ES_ST].addr  = i_st_addr;
    evt_new[ES_ST].info  = {24'd0, AXI_ID_STORE, 2'b00, i_st_resp};
    evt_new[0]           = '0;
    evt_new[0].valid     = i_to_valid;
    evt_new[0].cls       = ERR_TIMEOUT;
    evt_new[0].src       = SRC_AXI;
    evt_new[0].addr      = i_to_addr;
    evt_new[0].info      = {23'd0, i_to_write, i_to_id, 4'd0};
    // FIFO parity, one source per FIFO ID: a control-field error outranks a data-field
    // one of the same cycle. The control fields of the fetch buffer, the B tracker and
    // the W-order FIFO are fatal control state.
    for (int f = 0; f < NFID; f++) begin
      fifo_id_t fid;
      fid = FID_LOAD + FIFO_ID_W'(f);
      evt_new[1+f] = '0;
      evt_new[1+f].valid = i_par_data_err[f] || i_par_ctrl_err[f];
      evt_new[1+f].src = SRC_DMA;
      evt_new[1+f].cls = i_par_ctrl_err[f] ? (fid_ctrl_fatal(fid) ? ERR_CTRL_PAR : ERR_FIFO_CTRL) :
          ERR_FIFO_DATA;
      evt_new[1+f].info = {23'd0, i_par_ctrl_err[f], 3'd0, fid};
    end
  end

  always_comb begin
    evt_take = '0;
    for (int s = NES - 1; s >= 0; s--) begin
      if (evt_pend_r[s].valid) begin
        evt_take    = '0;
        evt_take[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NES; s++) begin
        evt_pend_r[s] <= '0;
      end
      err_r <= '0;
    end else begin
      err_r <= '0;
      for (int s = 0; s < NES; s++) begin
        if (evt_take[s]) begin
          err_r <= evt_pend_r[s];
        end
        if (!evt_pend_r[s].valid || evt_take[s]) begin
          evt_pend_r[s] <= evt_new[s];
        end
      end
    end
  end

  assign o_err = err_r;

  // A new report that finds its slot still full (and not leaving) is dropped.
  logic err_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_lost_r <= 1'b0;
    end else begin
      err_lost_r <= 1'b0;
      for (int s = 0; s < NES; s++) begin
        if (evt_new[s].valid && evt_pend_r[s].valid && !evt_take[s]) begin
          err_lost_r <= 1'b1;
        end
      end
    end
  end

  assign o_err_lost = err_lost_r;

`ifndef SYNTHESIS
  a_err_onehot_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(evt_take));
`endif

endmodule
