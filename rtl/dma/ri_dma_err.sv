// ri_dma_err: error report queue of the DMA engine. Fourteen sources, each with one
// pending slot: 0 timeouts (SRC_AXI), 1..11 FIFO parity of internal FIFOs 21..28 and
// 31..33 (one per ID), 12 store write errors, 13 load data errors (SRC_DMA). A slot
// keeps only the fields its source varies; the report is rebuilt when it is sent. The output register takes the
// pending report of the lowest slot per cycle, so command-class reports go before data
// errors. A report arriving while its slot is full and not leaving is dropped and
// o_err_lost pulses.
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
    // FIFO parity errors, index f = FIFO ID fid_of(f)
    input  logic     [   NFID-1:0] i_par_data_err,
    input  logic     [   NFID-1:0] i_par_ctrl_err,
    // reports
    output err_evt_t               o_err,
    output logic                   o_err_lost
);

  // Command-class reports go first, so a stream of load data errors (at most one per
  // cycle, always served by its own slot when nothing else waits) cannot starve them.
  // A dropped report has an earlier one of its kind in the task result and the log.
  // Each slot holds only the fields its source can vary: the class, source and the
  // constant parts of the address and detail are rebuilt when the slot is sent.
  localparam int unsigned NES = 3 + NFID;
  localparam int unsigned ES_TO = 0;  // slot of the timeouts
  localparam int unsigned ES_PAR = 1;  // first FIFO parity slot
  localparam int unsigned ES_ST = 1 + NFID;  // slot of the store write errors
  localparam int unsigned ES_LD = 2 + NFID;  // slot of the load data errors

  typedef struct packed {
    logic               write;
    logic [AXI_IDW-1:0] id;
    logic [AXI_AW-1:0]  addr;
  } to_slot_t;
  typedef struct packed {
    logic [AXI_AW-1:0] addr;
    logic [1:0]        resp;
  } st_slot_t;
  typedef struct packed {
    logic [3:0]        cls;
    logic [AXI_AW-1:0] addr;
    logic [1:0]        resp;
    logic              ch;
  } ld_slot_t;

  logic     [ NES-1:0] new_v;  // a report arrives for the slot
  logic     [ NES-1:0] pend_r;  // the slot holds a report (control state)
  logic     [ NES-1:0] take;  // the slot's report leaves now
  logic     [ NES-1:0] load;  // the slot takes its new report
  to_slot_t            to_r;
  logic     [NFID-1:0] par_ctrl_r;  // FIFO slots: control-field error
  st_slot_t            st_r;
  ld_slot_t            ld_r;
  err_evt_t            evt_out;  // report of the slot that leaves
  err_evt_t            err_r;

  always_comb begin
    new_v               = '0;
    new_v[ES_TO]        = i_to_valid;
    new_v[ES_PAR+:NFID] = i_par_data_err | i_par_ctrl_err;
    new_v[ES_ST]        = i_st_valid;
    new_v[ES_LD]        = i_ld_valid;
  end

  // Lowest pending slot leaves.
  always_comb begin
    take = '0;
    for (int s = NES - 1; s >= 0; s--) begin
      if (pend_r[s]) begin
        take    = '0;
        take[s] = 1'b1;
      end
    end
  end
  assign load = ~pend_r | take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= (pend_r & ~load) | (new_v & load);
    end
  end

  // Slot fields: datapath, loaded with the slot's report.
  always_ff @(posedge i_clk) begin
    if (load[ES_TO] && i_to_valid) begin
      to_r.write <= i_to_write;
      to_r.id    <= i_to_id;
      to_r.addr  <= i_to_addr;
    end
    for (int f = 0; f < NFID; f++) begin
      if (load[ES_PAR+f] && new_v[ES_PAR+f]) begin
        par_ctrl_r[f] <= i_par_ctrl_err[f];
      end
    end
    if (load[ES_ST] && i_st_valid) begin
      st_r.addr <= i_st_addr;
      st_r.resp <= i_st_resp;
    end
    if (load[ES_LD] && i_ld_valid) begin
      ld_r.cls  <= i_ld_cls;
      ld_r.addr <= i_ld_addr;
      ld_r.resp <= i_ld_resp;
      ld_r.ch   <= i_ld_ch;
    end
  end

  // The report of the leaving slot. FIFO parity, one source per FIFO ID: a control-field
  // error outranks a data-field one of the same cycle. The control fields of the fetch
  // buffer, the B tracker, the W-order FIFO, the client request FIFOs, the completion B
  // buffer and the watchdog's issue-time FIFOs are fatal control state.
  always_comb begin
    evt_out = '0;
    if (take[ES_TO]) begin
      evt_out.cls  = ERR_TIMEOUT;
      evt_out.src  = SRC_AXI;
      evt_out.addr = to_r.addr;
      evt_out.info = {23'd0, to_r.write, to_r.id, 4'd0};
    end
    for (int f = 0; f < NFID; f++) begin
      fifo_id_t fid;
      fid = fid_of(f);
      if (take[ES_PAR+f]) begin
        evt_out.src = SRC_DMA;
        evt_out.cls = par_ctrl_r[f] ? (fid_ctrl_fatal(fid) ? ERR_CTRL_PAR : ERR_FIFO_CTRL) :
            ERR_FIFO_DATA;
        evt_out.info = {23'd0, par_ctrl_r[f], 2'd0, fid};
      end
    end
    if (take[ES_ST]) begin
      evt_out.cls  = ERR_WR_BUS;
      evt_out.src  = SRC_DMA;
      evt_out.addr = st_r.addr;
      evt_out.info = {24'd0, AXI_ID_STORE, 2'b00, st_r.resp};
    end
    if (take[ES_LD]) begin
      evt_out.cls  = ld_r.cls;
      evt_out.src  = SRC_DMA;
      evt_out.addr = ld_r.addr;
      evt_out.info = {24'd0, ld_r.ch ? AXI_ID_LOAD1 : AXI_ID_LOAD0, 2'b00, ld_r.resp};
    end
    evt_out.valid = take != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= evt_out;
    end
  end

  assign o_err = err_r;

  // A new report that finds its slot still full (and not leaving) is dropped.
  logic err_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_lost_r <= 1'b0;
    end else begin
      err_lost_r <= (new_v & ~load) != '0;
    end
  end

  assign o_err_lost = err_lost_r;

`ifndef SYNTHESIS
  a_err_onehot_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take));
`endif

endmodule
