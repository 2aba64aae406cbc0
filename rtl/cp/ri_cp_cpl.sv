// ri_cp_cpl: completion record writer. Takes records (i_rec_push while o_rec_ready) into
// a REC_Q-entry queue, so the execution sequencer hands a record over while the previous
// one still waits for its B response, and writes each as one burst of
// CPL_BYTES / bytes-per-beat beats at cpl_base + 32 * (desc_index mod 2^ring_log2),
// address and data offered together,
// waits for its B response, then increments the consumer index and pulses the done
// (irq_en set) and command-error (aborted) events. Records are therefore written and
// counted in ring order; the next record is taken only after the B response. A B
// response with SLVERR/DECERR is reported (o_bus_err) and the index still advances.
// Latency: push to AW/W valid two cycles (queue, then the send registers) when the writer
// is idle; B to cons_index one cycle. One record write is in flight at a time.
module ri_cp_cpl
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NBY = WB / 8
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_halt,         // fatal: accept no new record
    /* verilator lint_off UNUSEDSIGNAL */  // bits [4:0] forced to zero (record alignment)
    input  logic     [  AXI_AW-1:0] i_cpl_base,     // 32-byte aligned
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [         3:0] i_ring_log2,
    // record from the execution sequencer
    input  logic                    i_rec_push,
    output logic                    o_rec_ready,
    input  cpl_rec_t                i_rec,
    input  logic                    i_irq_en,
    input  logic                    i_aborted,
    // write client
    output logic                    o_aw_valid,
    input  logic                    i_aw_ready,
    output logic     [  AXI_AW-1:0] o_aw_addr,
    output logic     [AXI_LENW-1:0] o_aw_len,
    output logic                    o_w_valid,
    input  logic                    i_w_ready,
    output logic     [      WB-1:0] o_w_data,
    output logic     [     NBY-1:0] o_w_strb,
    output logic                    o_w_last,
    input  logic                    i_b_valid,
    output logic                    o_b_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // bit 1 alone marks SLVERR and DECERR
    input  logic     [         1:0] i_b_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    // results
    output logic     [        15:0] o_cons_index,
    output logic                    o_evt_done,     // record with irq_en written
    output logic                    o_evt_cmd_err,  // record with status ABORTED written
    output logic                    o_bus_err,      // record write answered with an error
    output logic     [  AXI_AW-1:0] o_bus_addr
);

  localparam int unsigned BEATS = CPL_BITS / WB;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned SLOT_SHIFT = $clog2(CPL_BYTES);
  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(BEATS - 1);
  localparam int unsigned REC_Q = 2;  // queued records besides the one being written
  localparam int unsigned QW = CPL_BITS + 2;  // {irq_en, aborted, record}

  typedef enum logic [1:0] {
    CW_IDLE,  // wait for a record
    CW_SEND,  // address and data beats offered
    CW_RESP   // wait for the B response
  } cw_state_e;

  cw_state_e                       state_r;
  cw_state_e                       state_nxt;
  logic                            aw_pend_r;
  logic                            w_pend_r;
  logic      [         BEAT_W-1:0] beat_r;
  logic      [       CPL_BITS-1:0] data_r;
  logic      [       CPL_BITS-1:0] data_shift;
  logic      [         AXI_AW-1:0] addr_r;
  logic                            irq_en_r;
  logic                            aborted_r;
  logic      [               15:0] cons_r;
  logic                            aw_fire;
  logic                            w_fire;
  logic                            w_fire_last;
  logic                            b_fire;
  logic      [         AXI_AW-1:0] rec_addr;
  logic                            take;  // the writer takes the queue head
  logic                            q_push_ready;
  logic                            q_valid;
  logic      [             QW-1:0] q_head;
  cpl_rec_t                        q_rec;
  logic      [$clog2(REC_Q+1)-1:0] q_count;
  logic                            q_perr;

  ri_fifo #(
      .WIDTH (QW),
      .DEPTH (REC_Q),
      .PARITY(1'b0)
  ) u_rec_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_rec_push),
      .o_push_ready(q_push_ready),
      .i_push_data ({i_irq_en, i_aborted, i_rec}),
      .o_pop_valid (q_valid),
      .i_pop_ready (take),
      .o_pop_data  (q_head),
      .o_count     (q_count),
      .o_parity_err(q_perr)
  );

  assign q_rec = cpl_rec_t'(q_head[CPL_BITS-1:0]);
  // Records handed over before a fatal error are still written, in order.
  assign take  = (state_r == CW_IDLE) && q_valid;

  logic unused_q;
  assign unused_q = ^{q_count, q_perr};

  always_comb begin
    logic [15:0] slot_mask;
    slot_mask = 16'((32'd1 << i_ring_log2) - 32'd1);
    rec_addr  = {i_cpl_base[AXI_AW-1:SLOT_SHIFT], SLOT_SHIFT'(0)} +
                (AXI_AW'(q_rec.desc_index & slot_mask) << SLOT_SHIFT);
  end

  assign aw_fire     = aw_pend_r && i_aw_ready;
  assign w_fire      = w_pend_r && i_w_ready;
  assign w_fire_last = w_fire && (beat_r == BEAT_LAST);
  assign b_fire      = i_b_valid && o_b_ready;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      CW_IDLE: if (take) state_nxt = CW_SEND;
      CW_SEND: begin
        if ((!aw_pend_r || aw_fire) && (!w_pend_r || w_fire_last)) begin
          state_nxt = CW_RESP;
        end
      end
      CW_RESP: if (b_fire) state_nxt = CW_IDLE;
      default: state_nxt = CW_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= CW_IDLE;
      aw_pend_r <= 1'b0;
      w_pend_r  <= 1'b0;
      beat_r    <= '0;
      cons_r    <= '0;
    end else begin
      state_r <= state_nxt;
      if (take) begin
        aw_pend_r <= 1'b1;
        w_pend_r  <= 1'b1;
        beat_r    <= '0;
      end else begin
        if (aw_fire) begin
          aw_pend_r <= 1'b0;
        end
        if (w_fire) begin
          beat_r <= beat_r + BEAT_W'(1);
        end
        if (w_fire_last) begin
          w_pend_r <= 1'b0;
        end
      end
      if (b_fire) begin
        cons_r <= cons_r + 16'd1;
      end
    end
  end

  // Data register shifts down one beat per accepted W beat: no wide beat multiplexer.
  always_ff @(posedge i_clk) begin
    if (take) begin
      data_r    <= q_rec;
      addr_r    <= rec_addr;
      irq_en_r  <= q_head[QW-1];
      aborted_r <= q_head[QW-2];
    end else if (w_fire) begin
      data_r <= data_shift;
    end
  end

  if (BEATS > 1) begin : g_shift
    assign data_shift = {{WB{1'b0}}, data_r[CPL_BITS-1:WB]};
  end else begin : g_no_shift
    assign data_shift = data_r;
  end

  assign o_rec_ready   = q_push_ready && !i_halt;
  assign o_aw_valid    = aw_pend_r;
  assign o_aw_addr     = addr_r;
  assign o_aw_len      = AXI_LENW'(BEATS - 1);
  assign o_w_valid     = w_pend_r;
  assign o_w_data      = data_r[WB-1:0];
  assign o_w_strb      = '1;
  assign o_w_last      = (beat_r == BEAT_LAST);
  assign o_b_ready     = (state_r == CW_RESP);
  assign o_cons_index  = cons_r;
  assign o_evt_done    = b_fire && irq_en_r;
  assign o_evt_cmd_err = b_fire && aborted_r;
  assign o_bus_err     = b_fire && i_b_resp[1];
  assign o_bus_addr    = addr_r;

  // ------------------------------------------------------------ elaboration checks
  if (BEATS < 1 || BEATS * WB != CPL_BITS || BEATS > MAX_BURST) begin : g_bad_beats
    $error("ri_cp_cpl: completion record must be 1..%0d whole beats", MAX_BURST);
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw_addr
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w_data
  ) && $stable(
      o_w_last
  ));
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_push |-> o_rec_ready);
  a_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == CW_RESP |-> !o_aw_valid && !o_w_valid);
`endif

endmodule
