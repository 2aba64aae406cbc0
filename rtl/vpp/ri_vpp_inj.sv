// ri_vpp_inj: error injection and error reports of the post-processor's parity-protected
// storage. Injection (target INJ_FIFO, FIFO ID in inj_mask[3:0], field in inj_mask[4]):
// ID 11 is the read-response storage (parameter response FIFO and residual word buffers),
// data field only; ID 12 the transpose buffer's pending output words, data field (data
// and poison) or control field (word address and strobes). o_flip_* tells the writer of
// the next entry of the selected FIFO to store it with inverted parity; with inj_every
// clear this happens once per arming, and o_inj_done pulses the cycle after.
// Reports: a data-field parity error (ERR_FIFO_DATA) or control-field parity error
// (ERR_FIFO_CTRL) detected in a cycle gives one registered o_err pulse the cycle after
// (control class first when both occur); addr and info are zero.
module ri_vpp_inj
  import ri_cfg_pkg::*;
  import ri_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    // injection fields of the register file
    input  logic           i_inj_arm,
    input  logic           i_inj_every,
    input  logic           i_inj_fifo,        // inj_target == INJ_FIFO
    input  logic     [4:0] i_inj_sel,         // inj_mask[4:0]: field and FIFO ID
    // writes of the protected storage
    input  logic           i_wr_rsp,          // a read-response word is stored (ID 11)
    input  logic           i_wr_pend,         // a pending output word is stored (ID 12)
    output logic           o_flip_rsp,        // store it with inverted data parity
    output logic           o_flip_pend_data,
    output logic           o_flip_pend_ctrl,
    output logic           o_inj_done,
    // parity errors found when an entry is read
    input  logic           i_perr_data,
    input  logic           i_perr_ctrl,
    output err_evt_t       o_err
);

  localparam logic [3:0] ID_RSP = 4'd11;
  localparam logic [3:0] ID_PEND = 4'd12;

  logic inj_used_r;  // single-shot injection applied while armed
  logic inj_done_r;
  logic inj_ok;
  logic apply;

  assign inj_ok           = i_inj_arm && i_inj_fifo && (i_inj_every || !inj_used_r);
  assign o_flip_rsp       = inj_ok && (i_inj_sel[3:0] == ID_RSP) && !i_inj_sel[4] && i_wr_rsp;
  assign o_flip_pend_data = inj_ok && (i_inj_sel[3:0] == ID_PEND) && !i_inj_sel[4] && i_wr_pend;
  assign o_flip_pend_ctrl = inj_ok && (i_inj_sel[3:0] == ID_PEND) && i_inj_sel[4] && i_wr_pend;
  assign apply            = o_flip_rsp || o_flip_pend_data || o_flip_pend_ctrl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_used_r <= 1'b0;
      inj_done_r <= 1'b0;
    end else begin
      inj_done_r <= apply && !i_inj_every;
      if (!i_inj_arm) begin
        inj_used_r <= 1'b0;
      end else if (apply && !i_inj_every) begin
        inj_used_r <= 1'b1;
      end
    end
  end
  assign o_inj_done = inj_done_r;

  err_evt_t err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r       <= '0;
      err_r.valid <= i_perr_data || i_perr_ctrl;
      err_r.cls   <= i_perr_ctrl ? ERR_FIFO_CTRL : ERR_FIFO_DATA;
      err_r.src   <= SRC_VPP;
    end
  end
  assign o_err = err_r;

`ifndef SYNTHESIS
  a_one_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_flip_rsp, o_flip_pend_data, o_flip_pend_ctrl}
  ))
  else $error("ri_vpp_inj: more than one injection applied in a cycle");
`endif

endmodule
