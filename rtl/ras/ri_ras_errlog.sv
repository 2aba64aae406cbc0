// ri_ras_errlog: first-error capture and corrected-error counters, core clock.
// Capture: among the error reports valid in a cycle the lowest index wins; class,
// source, address, detail and the executing command's tag are held until cleared.
// A report arriving in the clear cycle is captured (the clear acts first), so no error
// is lost. MULTI records any further report while a capture is held, or several in one
// cycle. LOST records that a unit dropped a report before it reached the log (its own
// report queue was full, i_err_lost); it is independent of the capture and cleared with
// it (a loss in the clear cycle is kept). Counters: one saturating 32-bit counter per
// memory (scratchpad, accumulator), cleared by software. o_ce_evt is high the cycle
// after a counted corrected error leaves its counter at or above a non-zero threshold.
// o_fatal_evt is high in the cycle a fatal-class report (descriptor queue parity,
// control parity, hung drain) arrives.
// Latency: capture 1 cycle after the report; counters 1 cycle; o_ce_evt 2 cycles.
module ri_ras_errlog
  import ri_cfg_pkg::*;
  import ri_pkg::*;
(
    input  logic                  i_clk,           // core clock
    input  logic                  i_rst_n,         // core synchronous reset, active low
    // error reports
    input  err_evt_t [ERR_IN-1:0] i_err,           // one report per unit and cycle
    input  logic     [      15:0] i_cur_tag,       // tag of the executing command
    input  logic                  i_ce_spm,        // corrected scratchpad error
    input  logic                  i_ce_acc,        // corrected accumulator error
    input  logic     [ERR_IN-1:0] i_err_lost,      // a unit dropped a report (pulse)
    // register file
    input  logic                  i_clr_capture,   // clear the capture
    input  logic                  i_clr_ce,        // clear both counters
    input  logic     [      15:0] i_ce_threshold,  // corrected-error threshold, 0 = off
    output logic                  o_ef_valid,      // an error is captured
    output logic                  o_ef_multi,      // further errors since the capture
    output logic                  o_ef_lost,       // a report was dropped since the clear
    output logic     [       3:0] o_ef_cls,        // captured class
    output logic     [       3:0] o_ef_src,        // captured source
    output logic     [AXI_AW-1:0] o_ef_addr,       // captured address
    output logic     [      31:0] o_ef_info,       // captured detail
    output logic     [      15:0] o_ef_tag,        // captured command tag
    output logic     [      31:0] o_ce_spm_cnt,    // corrected scratchpad errors
    output logic     [      31:0] o_ce_acc_cnt,    // corrected accumulator errors
    output logic                  o_ce_evt,        // counted error at or past threshold
    output logic                  o_fatal_evt      // fatal-class report this cycle
);

  localparam int unsigned IDX_W = $clog2(ERR_IN);

  // ------------------------------------------------------------ report selection
  logic     [ERR_IN-1:0] err_valid;
  logic     [ERR_IN-1:0] err_fatal;
  logic                  any_err;
  logic                  several_err;
  logic     [ IDX_W-1:0] first_idx;
  err_evt_t              first_err;
  logic                  unused_first_valid;  // known set whenever the selection is used

  always_comb begin
    for (int unsigned k = 0; k < ERR_IN; k++) begin
      err_valid[k] = i_err[k].valid;
      err_fatal[k] = i_err[k].valid &&
                     (i_err[k].cls inside {ERR_DQ_PARITY, ERR_CTRL_PAR, ERR_HUNG});
    end
  end

  assign any_err     = (err_valid != '0);
  assign several_err = (err_valid & (err_valid - 1'b1)) != '0;

  // Lowest valid index: scan downward so the lowest one is assigned last.
  always_comb begin
    first_idx = '0;
    for (int k = ERR_IN - 1; k >= 0; k--) begin
      if (err_valid[k]) begin
        first_idx = IDX_W'(k);
      end
    end
  end

  assign first_err          = i_err[first_idx];
  assign unused_first_valid = first_err.valid;
  assign o_fatal_evt        = (err_fatal != '0);

  // ------------------------------------------------------------ lost reports
  logic ef_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ef_lost_r <= 1'b0;
    end else begin
      ef_lost_r <= (ef_lost_r && !i_clr_capture) || (i_err_lost != '0);
    end
  end

  // ------------------------------------------------------------ capture
  logic              ef_valid_r;
  logic              ef_valid_nxt;
  logic              ef_multi_r;
  logic              ef_multi_nxt;
  logic              ef_load;
  logic [       3:0] ef_cls_r;
  logic [       3:0] ef_src_r;
  logic [AXI_AW-1:0] ef_addr_r;
  logic [      31:0] ef_info_r;
  logic [      15:0] ef_tag_r;

  assign ef_load = any_err && (!ef_valid_r || i_clr_capture);

  always_comb begin
    ef_valid_nxt = ef_valid_r;
    ef_multi_nxt = ef_multi_r;
    if (i_clr_capture) begin
      ef_valid_nxt = 1'b0;
      ef_multi_nxt = 1'b0;
    end
    if (ef_load) begin
      ef_valid_nxt = 1'b1;
      ef_multi_nxt = several_err;
    end else if (any_err) begin
      ef_multi_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ef_valid_r <= 1'b0;
      ef_multi_r <= 1'b0;
    end else begin
      ef_valid_r <= ef_valid_nxt;
      ef_multi_r <= ef_multi_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ef_cls_r  <= '0;
      ef_src_r  <= '0;
      ef_addr_r <= '0;
      ef_info_r <= '0;
      ef_tag_r  <= '0;
    end else if (ef_load) begin
      ef_cls_r  <= first_err.cls;
      ef_src_r  <= first_err.src;
      ef_addr_r <= first_err.addr;
      ef_info_r <= first_err.info;
      ef_tag_r  <= i_cur_tag;
    end else if (i_clr_capture) begin
      ef_cls_r  <= '0;
      ef_src_r  <= '0;
      ef_addr_r <= '0;
      ef_info_r <= '0;
      ef_tag_r  <= '0;
    end
  end

  assign o_ef_valid = ef_valid_r;
  assign o_ef_multi = ef_multi_r;
  assign o_ef_lost  = ef_lost_r;
  assign o_ef_cls   = ef_cls_r;
  assign o_ef_src   = ef_src_r;
  assign o_ef_addr  = ef_addr_r;
  assign o_ef_info  = ef_info_r;
  assign o_ef_tag   = ef_tag_r;

  // ------------------------------------------------------------ corrected-error counters
  logic [31:0] ce_spm_r;
  logic [31:0] ce_spm_nxt;
  logic [31:0] ce_acc_r;
  logic [31:0] ce_acc_nxt;
  logic        counted_r;  // a corrected error was counted last cycle
  logic        counted_nxt;
  logic        ce_evt_r;
  logic        ce_evt_nxt;

  always_comb begin
    ce_spm_nxt = ce_spm_r;
    if (i_clr_ce) begin
      ce_spm_nxt = '0;
    end else if (i_ce_spm && (ce_spm_r != '1)) begin
      ce_spm_nxt = ce_spm_r + 1'b1;
    end
  end

  always_comb begin
    ce_acc_nxt = ce_acc_r;
    if (i_clr_ce) begin
      ce_acc_nxt = '0;
    end else if (i_ce_acc && (ce_acc_r != '1)) begin
      ce_acc_nxt = ce_acc_r + 1'b1;
    end
  end

  // The threshold compare works on the registered counters, one cycle after the count,
  // to keep the increment and the compare in separate stages.
  assign counted_nxt = (i_ce_spm || i_ce_acc) && !i_clr_ce;

  always_comb begin
    ce_evt_nxt = counted_r && (i_ce_threshold != '0) &&
                 ((ce_spm_r >= 32'(i_ce_threshold)) || (ce_acc_r >= 32'(i_ce_threshold)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_spm_r  <= '0;
      ce_acc_r  <= '0;
      counted_r <= 1'b0;
      ce_evt_r  <= 1'b0;
    end else begin
      ce_spm_r  <= ce_spm_nxt;
      ce_acc_r  <= ce_acc_nxt;
      counted_r <= counted_nxt;
      ce_evt_r  <= ce_evt_nxt;
    end
  end

  assign o_ce_spm_cnt = ce_spm_r;
  assign o_ce_acc_cnt = ce_acc_r;
  assign o_ce_evt     = ce_evt_r;

`ifndef SYNTHESIS
  a_first_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    any_err |-> err_valid[first_idx] && ((err_valid & ((ERR_IN'(1) << first_idx) - 1'b1)) == '0))
  else $error("ri_ras_errlog: selected report is not the lowest valid one");
  a_capture_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ef_valid_r && !i_clr_capture |=> ef_valid_r && $stable(
      {ef_cls_r, ef_src_r, ef_addr_r, ef_info_r, ef_tag_r}
  ))
  else $error("ri_ras_errlog: capture changed before it was cleared");
  a_capture_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    any_err && !ef_valid_r |=> ef_valid_r && ef_cls_r == $past(
      first_err.cls
  ))
  else $error("ri_ras_errlog: first error not captured");
  a_spm_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ce_spm_r == '1 && !i_clr_ce |=> ce_spm_r == '1)
  else $error("ri_ras_errlog: scratchpad counter wrapped");
  a_acc_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ce_acc_r == '1 && !i_clr_ce |=> ce_acc_r == '1)
  else $error("ri_ras_errlog: accumulator counter wrapped");
`endif

endmodule
