// ri_dma_rob: shared read reorder buffer of the load channels. A burst reserves its beats
// (circular allocation at the tail, in burst order) before its AR is issued; the AR grant
// pushes {address, length, first slot} into the tracker of its channel. An R beat of
// channel c lands in slot tracker[c].slot + beat and sets the slot's valid bit, so data of
// either ID may arrive interleaved and out of order. The head drains valid slots in
// allocation order (which is row order) through the 1R1W RAM (one cycle) into a small
// output FIFO; a read is issued only when that FIFO has room for it.
// Parity (internal FIFO ID 21): each stored beat carries one even-parity bit per 64-bit
// lane over {poison, data}, computed at landing and checked when the beat leaves the
// output FIFO; a failing lane leaves poisoned and o_par_data_err pulses. Each tracker
// entry carries one parity bit, checked when a beat lands: a failing entry's beat is not
// written (its slot is not trusted) and o_par_ctrl_err pulses at the burst's first
// beat. i_flip_* invert the parity of the write in their cycle (error injection).
// Latency: R beat captured in cycle t is written at t, readable at t+1, in the output
// FIFO at t+2. One beat per cycle in and out. i_flush (after an abort drain) resets all.
module ri_dma_rob
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter  cfg_t        CFG   = CFG_VISION,
    localparam int unsigned WB    = CFG.WORD_BITS,
    localparam int unsigned NBY   = WB / 8,
    localparam int unsigned NSUB  = WB / SUB_BITS,
    localparam int unsigned BW    = $clog2(NBY),
    localparam int unsigned RB    = CFG.ROB_BEATS,
    localparam int unsigned RW    = $clog2(RB),
    localparam int unsigned NCH   = 2,                      // load channels
    // Per-channel limit plus one: the manager frees a slot at the last R handshake, one
    // cycle before the captured beat pops the tracker.
    localparam int unsigned TRK_D = CFG.AXI_MAX_RD / 2 + 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    // reservation (burst generator)
    input  logic                                 i_rsv_take,
    input  logic        [   BLENW:0]             i_rsv_beats,
    output logic                                 o_rsv_ok,
    output logic        [    RW-1:0]             o_rsv_slot,
    // tracker push at AR grant
    input  logic        [   NCH-1:0]             i_trk_push,
    input  dma_rd_trk_t                          i_trk          [NCH],
    output logic        [   NCH-1:0]             o_trk_empty,
    output logic        [   NCH-1:0][AXI_AW-1:0] o_trk_head_addr,
    // captured R beat of a load channel
    input  logic                                 i_r_valid,
    input  logic                                 i_r_ch,
    input  logic        [    WB-1:0]             i_r_data,
    input  logic        [  NSUB-1:0]             i_r_poison,
    input  logic        [       1:0]             i_r_resp,
    input  logic                                 i_r_last,
    // data error of a landing beat (one cycle)
    output logic                                 o_err_valid,
    output logic        [       3:0]             o_err_cls,
    output logic        [AXI_AW-1:0]             o_err_addr,
    output logic        [       1:0]             o_err_resp,
    output logic                                 o_err_ch,
    // parity: injection of the next write, errors found (one-cycle pulses)
    input  logic                                 i_flip_data,           // landing beat, lane 0
    input  logic                                 i_flip_ctrl,           // tracker push
    output logic                                 o_par_data_err,        // beat left with bad lanes
    output logic                                 o_par_ctrl_err,        // beat met a bad tracker
    // drained beats in allocation order
    output logic                                 o_beat_valid,
    input  logic                                 i_beat_ready,
    output logic        [    WB-1:0]             o_beat_data,
    output logic        [  NSUB-1:0]             o_beat_poison,
    output logic                                 o_empty
);

  if (RW > 8 || (RB & (RB - 1)) != 0) begin : g_bad_rob
    $error("ri_dma_rob: ROB_BEATS must be a power of two of at most 256");
  end

  localparam int unsigned OQ_D = 4;  // output FIFO entries
  localparam int unsigned OQ_CW = $clog2(OQ_D + 1);
  localparam int unsigned EW = WB + 2 * NSUB;  // stored beat: {parity, poison, data}
  localparam int unsigned TRW = $bits(dma_rd_trk_t) + 1;  // {parity, tracker}
  localparam int unsigned TCW = $clog2(TRK_D + 1);
  localparam int unsigned FRW = RW + 1;

  logic        [  FRW-1:0]            free_r;  // slots not reserved
  logic        [  FRW-1:0]            free_nxt;
  logic        [   RW-1:0]            tail_r;  // next slot to reserve
  logic        [   RW-1:0]            head_r;  // next slot to drain
  logic        [   RB-1:0]            slot_valid_r;  // slot holds landed, undrained data
  logic        [   RB-1:0]            slot_valid_nxt;
  logic                               rd_pend_r;  // RAM read issued last cycle
  logic                               drain_rd;  // RAM read this cycle
  logic        [OQ_CW-1:0]            oq_count;
  logic                               oq_push_ready;
  logic        [   RW-1:0]            rd_slot;
  logic        [   EW-1:0]            ram_rdata;

  // per-channel trackers and landing position
  logic        [  NCH-1:0]            trk_push_ready;
  logic        [  NCH-1:0]            trk_valid;
  logic        [  NCH-1:0]            trk_pop;
  dma_rd_trk_t                        trk_head                                           [NCH];
  logic        [  NCH-1:0][  TCW-1:0] trk_count;
  logic        [  NCH-1:0][BLENW-1:0] beat_r;  // next beat of the channel's oldest burst
  logic        [  NCH-1:0]            trk_perr;
  logic        [  NCH-1:0][  TRW-1:0] trk_word;  // stored {parity, tracker}
  logic        [  NCH-1:0]            trk_bad;  // head entry fails its parity
  logic                               land_ok;  // landing beat has a trusted tracker
  logic        [ NSUB-1:0]            land_par;
  dma_rd_trk_t                        land_trk;
  logic        [BLENW-1:0]            land_beat;
  logic        [   RW-1:0]            land_slot;
  logic        [ NSUB-1:0]            land_poison;
  logic                               land_bus_err;

  // ---------------------------------------------------------------- reservation
  assign o_rsv_ok   = (free_r >= FRW'(i_rsv_beats));
  assign o_rsv_slot = tail_r;

  always_comb begin
    free_nxt = free_r;
    if (i_rsv_take) begin
      free_nxt = free_nxt - FRW'(i_rsv_beats);
    end
    if (drain_rd) begin
      free_nxt = free_nxt + FRW'(1);
    end
  end

  logic [RW-1:0] tail_nxt;

  assign tail_nxt = i_rsv_take ? tail_r + RW'(i_rsv_beats) : tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      free_r <= FRW'(RB);
      tail_r <= '0;
    end else begin
      free_r <= free_nxt;
      tail_r <= tail_nxt;
    end
  end

  // ---------------------------------------------------------------- trackers
  for (genvar c = 0; c < NCH; c++) begin : g_trk
    ri_fifo #(
        .WIDTH (TRW),
        .DEPTH (TRK_D),
        .PARITY(0)
    ) u_trk (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_push_valid(i_trk_push[c]),
        .o_push_ready(trk_push_ready[c]),
        .i_push_data ({(^i_trk[c]) ^ i_flip_ctrl, i_trk[c]}),
        .o_pop_valid (trk_valid[c]),
        .i_pop_ready (trk_pop[c]),
        .o_pop_data  (trk_word[c]),
        .o_count     (trk_count[c]),
        .o_parity_err(trk_perr[c])
    );
    assign trk_head[c]        = dma_rd_trk_t'(trk_word[c][TRW-2:0]);
    assign trk_bad[c]         = trk_valid[c] && (^trk_word[c]);
    assign trk_pop[c]         = i_r_valid && (i_r_ch == 1'(c)) && i_r_last;
    assign o_trk_empty[c]     = !trk_valid[c];
    assign o_trk_head_addr[c] = trk_head[c].addr;

    logic [BLENW-1:0] beat_nxt;

    always_comb begin
      beat_nxt = beat_r[c];
      if (i_r_valid && (i_r_ch == 1'(c))) begin
        beat_nxt = i_r_last ? '0 : beat_r[c] + BLENW'(1);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        beat_r[c] <= '0;
      end else begin
        beat_r[c] <= beat_nxt;
      end
    end
  end

  // ---------------------------------------------------------------- landing
  assign land_trk = i_r_ch ? trk_head[1] : trk_head[0];
  assign land_beat = i_r_ch ? beat_r[1] : beat_r[0];
  assign land_slot = land_trk.slot[RW-1:0] + RW'(land_beat);
  assign land_bus_err = i_r_resp[1];  // SLVERR or DECERR
  assign land_poison = i_r_poison | {NSUB{land_bus_err}};
  assign land_ok = !(i_r_ch ? trk_bad[1] : trk_bad[0]);
  assign land_par = NSUB'(lane_parity(
      (MAX_LANES * SUB_BITS)'(i_r_data), MAX_LANES'(land_poison), NSUB
  )) ^ NSUB'(i_flip_data);
  // One report per burst: at its first beat (the beat counter does not use the entry).
  assign o_par_ctrl_err = i_r_valid && !land_ok && (land_beat == '0);

  assign o_err_valid = i_r_valid && (land_bus_err || (|i_r_poison));
  assign o_err_cls = land_bus_err ? ERR_RD_BUS : ERR_RPOISON;
  assign o_err_addr = land_trk.addr + AXI_AW'({land_beat, BW'(0)});
  assign o_err_resp = i_r_resp;
  assign o_err_ch = i_r_ch;

  ri_ram_1r1w #(
      .WIDTH(EW),
      .DEPTH(RB)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (drain_rd),
      .i_raddr(rd_slot),
      .o_rdata(ram_rdata),
      .i_we   (i_r_valid && land_ok),
      .i_waddr(land_slot),
      .i_wdata({land_par, land_poison, i_r_data})
  );

  // ---------------------------------------------------------------- drain
  assign rd_slot  = head_r;
  // Room check counts the read whose data is still in the RAM output register.
  assign drain_rd = slot_valid_r[head_r] && (32'(oq_count) + 32'(rd_pend_r) < OQ_D);

  always_comb begin
    slot_valid_nxt = slot_valid_r;
    if (drain_rd) begin
      slot_valid_nxt[head_r] = 1'b0;
    end
    if (i_r_valid && land_ok) begin
      slot_valid_nxt[land_slot] = 1'b1;
    end
  end

  logic [RW-1:0] head_nxt;

  assign head_nxt = drain_rd ? head_r + RW'(1) : head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      slot_valid_r <= '0;
      head_r       <= '0;
      rd_pend_r    <= 1'b0;
    end else begin
      slot_valid_r <= slot_valid_nxt;
      head_r       <= head_nxt;
      rd_pend_r    <= drain_rd;
    end
  end

  logic          oq_perr;
  logic [EW-1:0] oq_data;

  ri_fifo #(
      .WIDTH (EW),
      .DEPTH (OQ_D),
      .PARITY(0)
  ) u_oq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(rd_pend_r),
      .o_push_ready(oq_push_ready),
      .i_push_data (ram_rdata),
      .o_pop_valid (o_beat_valid),
      .i_pop_ready (i_beat_ready),
      .o_pop_data  (oq_data),
      .o_count     (oq_count),
      .o_parity_err(oq_perr)
  );

  // Parity check of the leaving beat: a failing lane leaves poisoned.
  logic [NSUB-1:0] oq_bad;

  assign oq_bad = oq_data[WB+NSUB+:NSUB] ^ NSUB'(lane_parity(
      (MAX_LANES * SUB_BITS)'(oq_data[WB-1:0]), MAX_LANES'(oq_data[WB+:NSUB]), NSUB
  ));
  assign o_beat_data = oq_data[WB-1:0];
  assign o_beat_poison = oq_data[WB+:NSUB] | (o_beat_valid ? oq_bad : '0);
  assign o_par_data_err = o_beat_valid && i_beat_ready && (|oq_bad);
  assign o_empty = (free_r == FRW'(RB)) && !rd_pend_r && !o_beat_valid;

  logic unused_ok;
  assign unused_ok = &{1'b0, trk_perr, oq_perr, trk_count};

`ifndef SYNTHESIS
  // Reservations never exceed the buffer.
  a_rsv_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_rsv_take |-> o_rsv_ok);
  a_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r <= FRW'(RB));
  // Every landing beat belongs to a tracked burst and lands in a free slot.
  a_land_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_r_valid |-> (i_r_ch ? trk_valid[1] : trk_valid[0]) &&
                  (!land_ok || !slot_valid_r[land_slot]));
  a_last_matches_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_r_valid && land_ok |-> (i_r_last == (land_beat == land_trk.len)));
  a_trk_no_overflow0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trk_push[0] |-> trk_push_ready[0]);
  a_trk_no_overflow1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trk_push[1] |-> trk_push_ready[1]);
  a_oq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) rd_pend_r |-> oq_push_ready);
`endif

endmodule
