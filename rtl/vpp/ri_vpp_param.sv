// ri_vpp_param: per-channel parameter prefetch. On i_start it reads the scratchpad words
// holding the i_nrec 16-byte records from i_base (byte address of the first record)
// through the read port, as fast as the port accepts and the response FIFO has room
// (credit: words in flight + words held <= FIFO depth, since responses cannot be
// back-pressured), and presents the records in order on o_rec_* (first-word
// fall-through, i_rec_pop takes one). WORD_BITS >= 128: a word holds WORD_BITS/128
// records, the first one selected by the base address. WORD_BITS = 64: a record is two
// words, so at most one record every two cycles. A record is poisoned when any
// sub-word it came from is. i_flush drops the FIFO; responses still in flight are
// discarded as they arrive (o_busy stays high until the last one).
// Latency: first record SPM_RD_LAT + 1 cycles after the first read is accepted.
module ri_vpp_param
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NBY = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA = spm_waddr_w(CFG)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    // job
    input  logic                   i_start,          // one-cycle start of a job's records
    input  logic      [SPM_AW-1:0] i_base,           // byte address of the first record
    input  logic      [       9:0] i_nrec,           // records of the job, 1..pass_channels
    // scratchpad read port
    output logic                   o_rd_valid,
    input  logic                   i_rd_ready,
    output logic      [    WA-1:0] o_rd_addr,
    input  logic                   i_rd_rsp_valid,
    input  logic      [    WB-1:0] i_rd_rsp_data,
    input  logic      [  NSUB-1:0] i_rd_rsp_poison,
    // records
    output logic                   o_rec_valid,
    output ch_param_t              o_rec,
    output logic                   o_rec_poison,
    input  logic                   i_rec_pop,
    output logic                   o_busy
);

  localparam int unsigned LB = $clog2(NBY);  // byte-in-word bits
  localparam int unsigned DEPTH = 4;  // response FIFO words
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RPW = (WB >= 128) ? WB / 128 : 1;  // records per word
  localparam int unsigned SLOT_W = (RPW > 1) ? $clog2(RPW) : 1;
  localparam int unsigned FW = WB + NSUB;

  // ------------------------------------------------------------ read issue
  logic [    WA-1:0] raddr_r;  // next word to read
  logic [      10:0] rwords_r;  // words still to read
  logic [ CNT_W-1:0] inflight_r;  // reads accepted, response not yet arrived
  logic [ CNT_W-1:0] discard_r;  // in-flight responses to drop after a flush
  logic [ CNT_W-1:0] fifo_cnt;
  logic              rd_acc;
  logic              rsp_keep;
  /* verilator lint_off UNUSEDSIGNAL */  // only its word-address bits are used
  logic [SPM_AW-1:0] last_byte;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      10:0] nwords;

  // Words spanned: from the first record's word to the last record's last byte.
  assign last_byte  = i_base + SPM_AW'({i_nrec, 4'h0}) - SPM_AW'(1);
  assign nwords     = 11'(last_byte[SPM_AW-1:LB]) - 11'(i_base[SPM_AW-1:LB]) + 11'd1;

  assign o_rd_valid = (rwords_r != '0) && ((32'(inflight_r) + 32'(fifo_cnt)) < DEPTH);
  assign o_rd_addr  = raddr_r;
  assign rd_acc     = o_rd_valid && i_rd_ready;
  assign rsp_keep   = i_rd_rsp_valid && (discard_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rwords_r   <= '0;
      inflight_r <= '0;
      discard_r  <= '0;
    end else begin
      inflight_r <= inflight_r + CNT_W'(rd_acc) - CNT_W'(i_rd_rsp_valid);
      if (i_flush) begin
        rwords_r  <= '0;
        discard_r <= inflight_r - CNT_W'(i_rd_rsp_valid);
      end else begin
        if (i_start) begin
          rwords_r <= nwords;
        end else if (rd_acc) begin
          rwords_r <= rwords_r - 11'd1;
        end
        if (i_rd_rsp_valid && discard_r != '0) begin
          discard_r <= discard_r - CNT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      raddr_r <= WA'(i_base[SPM_AW-1:LB]);
    end else if (rd_acc) begin
      raddr_r <= raddr_r + WA'(1);
    end
  end

  // ------------------------------------------------------------ response FIFO
  logic          fifo_push_ready;
  logic          fifo_valid;
  logic          fifo_pop;
  logic [FW-1:0] fifo_data;
  logic          fifo_perr;

  ri_fifo #(
      .WIDTH (FW),
      .DEPTH (DEPTH),
      .PARITY(1'b0)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(rsp_keep),
      .o_push_ready(fifo_push_ready),
      .i_push_data ({i_rd_rsp_poison, i_rd_rsp_data}),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (fifo_pop),
      .o_pop_data  (fifo_data),
      .o_count     (fifo_cnt),
      .o_parity_err(fifo_perr)
  );

  // ------------------------------------------------------------ record extraction
  logic [9:0] rrec_r;  // records still to present

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rrec_r <= '0;
    end else if (i_flush) begin
      rrec_r <= '0;
    end else if (i_start) begin
      rrec_r <= i_nrec;
    end else if (o_rec_valid && i_rec_pop) begin
      rrec_r <= rrec_r - 10'd1;
    end
  end

  if (WB >= 128) begin : g_wide
    // Slot of the next record inside the head word.
    logic [SLOT_W-1:0] slot_r;
    logic [     127:0] rec_bits;
    logic              rec_pois;
    logic              rec_last;

    assign rec_last = (rrec_r == 10'd1);

    always_comb begin
      rec_bits = fifo_data[127:0];
      rec_pois = |fifo_data[WB+:2];
      for (int unsigned s = 0; s < RPW; s++) begin
        if (32'(slot_r) == s) begin
          rec_bits = fifo_data[128*s+:128];
          rec_pois = |fifo_data[WB+2*s+:2];
        end
      end
    end

    if (RPW > 1) begin : g_slot
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          slot_r <= '0;
        end else if (i_start) begin
          slot_r <= SLOT_W'(i_base[LB-1:4]);
        end else if (o_rec_valid && i_rec_pop) begin
          slot_r <= (32'(slot_r) == RPW - 1) ? '0 : slot_r + SLOT_W'(1);
        end
      end
    end else begin : g_one
      assign slot_r = '0;
    end

    assign o_rec_valid  = fifo_valid && (rrec_r != '0);
    assign o_rec        = ch_param_t'(rec_bits);
    assign o_rec_poison = rec_pois;
    // The head word is done after its last slot or the job's last record.
    assign fifo_pop     = o_rec_valid && i_rec_pop && ((32'(slot_r) == RPW - 1) || rec_last);
  end else begin : g_narrow
    // WORD_BITS = 64: the first word of a record waits in a register for the second.
    logic [63:0] low_r;
    logic        low_pois_r;
    logic        have_low_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        have_low_r <= 1'b0;
      end else if (i_flush || i_start) begin
        have_low_r <= 1'b0;
      end else if (fifo_valid && !have_low_r && (rrec_r != '0)) begin
        have_low_r <= 1'b1;
      end else if (o_rec_valid && i_rec_pop) begin
        have_low_r <= 1'b0;
      end
    end
    always_ff @(posedge i_clk) begin
      if (fifo_valid && !have_low_r) begin
        low_r      <= fifo_data[63:0];
        low_pois_r <= fifo_data[WB];
      end
    end

    assign o_rec_valid = fifo_valid && have_low_r && (rrec_r != '0);
    assign o_rec = ch_param_t'({fifo_data[63:0], low_r});
    assign o_rec_poison = fifo_data[WB] | low_pois_r;
    assign fifo_pop = (fifo_valid && !have_low_r && (rrec_r != '0)) || (o_rec_valid && i_rec_pop);
  end

  assign o_busy = (rwords_r != '0) || (inflight_r != '0) || fifo_valid;

  // ------------------------------------------------------------ parameter checks
  if (WB != 64 && (WB % 128) != 0) begin : g_bad_wb
    $error("ri_vpp_param: WORD_BITS must be 64 or a multiple of 128");
  end

`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
      o_rd_addr
  )))
  else $error("ri_vpp_param: read request changed before it was accepted");
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_keep |-> fifo_push_ready)
  else $error("ri_vpp_param: response arrived without FIFO room");
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp_valid |-> (inflight_r != '0))
  else $error("ri_vpp_param: read response without a request");
  a_no_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fifo_perr)
  else $error("ri_vpp_param: parity error from a FIFO built without parity");
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (rwords_r == '0 && rrec_r == '0))
  else $error("ri_vpp_param: job started while records are pending");
  a_base_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (i_base[3:0] == 4'h0 && i_nrec != '0))
  else $error("ri_vpp_param: parameter records must be 16-byte aligned and non-empty");
`endif

endmodule
