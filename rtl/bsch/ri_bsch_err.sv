// ri_bsch_err: error reports of the bitmap scheduler (errors chapter, Internal FIFO parity,
// IDs 13, 14 and 30). One report per popped group-queue entry: a control-field error
// (command error, abort) is reported before a data-field error of the same entry (data
// error, poisoned weights). A tile-queue report waits in a one-entry register behind a
// group-queue report of the same cycle and behind the flush cycle; the tile queue offers
// its next report only when that register is free or drains this cycle (o_tq_take marks
// it reported). A scale-record report (ID 30, data field, at the take of a failing
// record) waits in its own one-entry register behind both; while it waits no failing
// record is taken (ri_bsch_top holds it at the buffer head), so none goes unreported.
// o_err is a register: class, SRC_BSCH, info = the entry field, addr 0.
module ri_bsch_err
  import ri_pkg::*;
(
    input  logic           i_clk,       // clock
    input  logic           i_rst_n,     // synchronous reset, active low
    input  logic           i_flush,     // drop a report due next cycle
    // group queue: the entry popped this cycle
    input  logic           i_gq_ctrl,   // control-field parity fails
    input  logic           i_gq_data,   // data-field parity fails
    input  logic     [7:0] i_gq_entry,  // its accumulator entry
    // tile queue: the first head tile with an error not yet reported
    input  logic           i_tq_valid,  // a report is offered
    input  logic           i_tq_ctrl,   // its control field fails (else its data)
    input  logic     [7:0] i_tq_entry,  // its entry field
    output logic           o_tq_take,   // the report is taken
    // scale-record buffer: the record taken this cycle fails its parity
    input  logic           i_wq_err,    // data-field parity error at the take (only
                                        // while no record report waits)
    input  logic     [7:0] i_wq_entry,  // the record's entry field as stored
    // report
    output err_evt_t       o_err,       // error event
    output logic           o_pend,      // a tile-queue report waits
    output logic           o_wq_pend    // a scale-record report waits
);

  logic           gq_err;
  logic           tq_drain;
  logic           tq_pend_r;
  logic           tq_pend_ctrl_r;
  logic     [7:0] tq_pend_entry_r;
  logic           wq_drain;
  logic           wq_pend_r;
  logic     [7:0] wq_pend_entry_r;
  err_evt_t       err_r;

  assign gq_err    = i_gq_ctrl || i_gq_data;
  assign tq_drain  = tq_pend_r && !gq_err && !i_flush;
  assign o_tq_take = i_tq_valid && (!tq_pend_r || tq_drain);
  assign wq_drain  = wq_pend_r && !gq_err && !tq_pend_r && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tq_pend_r <= 1'b0;
      wq_pend_r <= 1'b0;
    end else begin
      tq_pend_r <= o_tq_take || (tq_pend_r && !tq_drain);
      wq_pend_r <= i_wq_err || (wq_pend_r && !wq_drain);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wq_err) begin
      wq_pend_entry_r <= i_wq_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_tq_take) begin
      tq_pend_ctrl_r  <= i_tq_ctrl;
      tq_pend_entry_r <= i_tq_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      err_r.valid <= 1'b0;
    end else begin
      err_r.valid <= gq_err || tq_pend_r || wq_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gq_err) begin
      err_r.cls  <= i_gq_ctrl ? ERR_FIFO_CTRL : ERR_FIFO_DATA;
      err_r.src  <= SRC_BSCH;
      err_r.addr <= '0;
      err_r.info <= 32'(i_gq_entry);
    end else if (tq_pend_r) begin
      err_r.cls  <= tq_pend_ctrl_r ? ERR_FIFO_CTRL : ERR_FIFO_DATA;
      err_r.src  <= SRC_BSCH;
      err_r.addr <= '0;
      err_r.info <= 32'(tq_pend_entry_r);
    end else if (wq_pend_r) begin
      err_r.cls  <= ERR_FIFO_DATA;
      err_r.src  <= SRC_BSCH;
      err_r.addr <= '0;
      err_r.info <= 32'(wq_pend_entry_r);
    end
  end

  assign o_err     = err_r;
  assign o_pend    = tq_pend_r;
  assign o_wq_pend = wq_pend_r;

`ifndef SYNTHESIS
  a_tq_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tq_take |-> i_tq_valid)
  else $error("ri_bsch_err: tile-queue report taken without one offered");
  a_wq_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wq_err |-> !wq_pend_r)
  else $error("ri_bsch_err: scale-record report while an earlier one waits");
`endif

endmodule
