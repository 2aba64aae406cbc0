// ri_bsch_top: bitmap scheduler. Priority encoders turn each tile header into its ordered
// (row, column) non-zeros. INT8: the slot packer fills NUM_SLOTS slots per cycle from one
// segment, closing a group only when full or at the segment end. BF16: groups of up to two
// tile rows of one segment with different rows (Vision-inference), or one product per
// cycle (Sensor-hub). FP8: groups of up to four such rows on slot indices 2j, decided from
// two segments of a job so that dense groups interleave (Vision-inference), or one half
// quad per cycle (Sensor-hub). INT4 weights: values converted before the queue; the group
// closing a gend segment takes the next scale record (two-entry buffer, parity ID 30) and
// is held without one. A group issues (t0) only when its window buffer is full, one cycle
// late when its quad sums would reach an accumulator in the cycle after the previous
// group's (FP32 spacing) or it follows a gend group of its entry (INT4 spacing). Selects
// go to the window at t0, weights to the MAC array at t0 + AWIN_SEL_LAT, row tags and group
// information to the accumulator at t0 + AWIN_SEL_LAT + MAC_LAT through delay lines.
// Pipeline: encoders (I) -> tile queue (ID 14) -> decision (A) -> select (B) -> group queue
// (ID 13) -> issue register (t0) -> delay lines; records (ID 30) -> A. After the job_last
// group of a buffer no group of that buffer issues until the window has dropped
// i_win_full for it. Handshakes: tile bundle prefix-valid, o_tile_ready (a register) takes
// every valid tile; o_wsc_ready from the record buffer's count. No output depends
// combinationally on an input. Nothing after the issue register stalls.
module ri_bsch_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_bsch_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned KW = kcol_w(CFG),
    localparam int unsigned TPC = CFG.WSD_TPC
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // element type only
    input  layer_t                     i_layer,
    // register fields: error injection only
    input  csr_t                       i_csr,
    /* verilator lint_on UNUSEDSIGNAL */
    // tile bundle from the weight stream decoder
    input  logic     [TPC-1:0]         i_tile_valid,
    input  tile_t    [TPC-1:0]         i_tile,
    output logic                       o_tile_ready,
    // INT4 scale records from the weight stream decoder, one per seg_last && gend tile
    input  logic                       i_wsc_valid,
    input  wsc_t                       i_wsc,
    output logic                       o_wsc_ready,
    // window buffer status
    input  logic     [    1:0]         i_win_full,
    input  logic                       i_acc_hold,        // accumulator report queue lacks room
    // select stage (t0) to the activation window
    output logic                       o_sel_valid,
    output grp_t                       o_sel_grp,
    output logic     [  S-1:0][KW-1:0] o_sel_kcol,
    // weights (t0 + AWIN_SEL_LAT) to the MAC array
    output logic                       o_mac_valid,
    output logic                       o_mac_dtype,
    output logic     [  S-1:0]         o_mac_slot_valid,
    output logic     [  S-1:0][  15:0] o_mac_wt,
    output logic     [  S-1:0]         o_mac_wpoison,
    // row tags and group (t0 + AWIN_SEL_LAT + MAC_LAT) to the accumulator
    output logic                       o_acc_valid,
    output grp_t                       o_acc_grp,
    output logic     [  S-1:0]         o_acc_slot_valid,
    output logic     [  S-1:0][   1:0] o_acc_row,
    // statistics: valid slots issued this cycle
    output logic     [    7:0]         o_nz_slots,
    // control
    input  logic                       i_flush,
    output logic                       o_idle,
    output err_evt_t                   o_err,
    output logic                       o_inj_done
);

  localparam int unsigned GQ_DEPTH = 4;
  localparam int unsigned WQ_DEPTH = 2;  // scale-record buffer: one record per cycle
  localparam int unsigned MAC_D = AWIN_SEL_LAT;
  localparam int unsigned ACC_D = AWIN_SEL_LAT + MAC_LAT;
  localparam int unsigned H = TPC + 2;  // tiles examined by the INT8 decision
  localparam int unsigned TDI = 1 << $clog2(H + 2 * TPC);  // tile queue depth, not FP8
  localparam int unsigned NPW = 3;  // BF16 pop count width
  localparam bit FQUAD = (S == 2 * TILE_ELEMS);  // FP8 quads (else halves, S = 4)
  localparam int unsigned KB = FQUAD ? 2 : 0;  // FP8 back stream: tiles shown
  // FP8 quads: the front segment's tiles, the back stream's taken tiles (held until the
  // front closes) and the next segment's first tiles must fit, so twice the depth.
  localparam int unsigned TD = FQUAD ? 2 * TDI : TDI;  // tile queue depth
  localparam int unsigned TDW = $clog2(TD);
  localparam int unsigned NFIFO = 2;  // parity-protected storage: group and tile queue
  localparam int unsigned F_GQ = 0;  // ri_fifo_inj index of the group queue (FID_BSCH_GQ)
  localparam int unsigned F_TQ = 1;  // ri_fifo_inj index of the tile queue (FID_BSCH_TQ)

  typedef struct packed {
    grp_t          grp;
    logic          dep;         // BF16: shares an accumulator with the group before it
    logic [S-1:0]  slot_valid;
    slot_t [S-1:0] slot;
  } group_t;

  typedef struct packed {
    logic               dtype;
    logic [S-1:0]       slot_valid;
    logic [S-1:0][15:0] wt;
    logic [S-1:0]       wpoison;
  } mac_side_t;

  typedef struct packed {
    grp_t              grp;
    logic [S-1:0]      slot_valid;
    logic [S-1:0][1:0] row;
  } acc_side_t;

  // ------------------------------------------------------------ signals
  logic                               bf16;
  logic                               fp8;
  logic      [                 TDW:0] tq_count;
  logic      [               TDW-1:0] bk_ptr;
  ptile_t    [                  KB:0] bk_head;
  logic      [                  KB:0] bk_ok;
  logic                               sl_valid;
  logic      [               TDW-1:0] sl_ptr;
  logic      [                 TDW:0] sl_off;
  logic                               sl_jl;
  logic      [                 TDW:0] f8_npop;
  logic                               f8_valid;
  group_t                             f8_grp;
  logic                               f8_idle;
  ptile_t    [                 H-1:0] head;
  logic      [                 H-1:0] head_valid;
  logic      [                 TDW:0] npop;
  logic      [                 TDW:0] i8_npop;
  logic      [               NPW-1:0] bf_npop;
  logic                               tq_empty;
  logic                               i8_valid;
  group_t                             i8_grp;
  logic                               i8_idle;
  logic                               bf_valid;
  group_t                             bf_grp;
  logic                               bf_idle;
  logic                               pk_grp_valid;
  group_t                             pk_grp;
  logic                               grp_room;
  logic                               gq_push;
  logic                               gq_push_ready;
  logic                               gq_valid;
  group_t                             gq_head;
  logic      [$clog2(GQ_DEPTH+1)-1:0] gq_count;
  logic                               gq_ctrl_err;
  logic                               gq_data_err;
  logic                               int4;
  logic                               wq_valid;
  logic      [        $bits(wsc_t):0] wq_out;  // {parity, record}
  wsc_t                               wq_rec;
  logic                               wq_take;
  logic                               i8_take;
  logic                               bf_take;
  logic                               wq_push;
  logic                               wq_perr;
  logic                               wq_flip_data;
  logic                               wq_flip_ctrl;
  logic                               wq_inj_done;
  logic                               gq_inj_done;
  logic                               wq_pend;
  logic                               wq_hold;
  logic                               wq_offer;
  /* verilator lint_off UNUSEDSIGNAL */  // record buffer: count and FIFO parity unused
  logic      [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  logic                               wq_fifo_par;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [             NFIFO-1:0] inj_wr;
  logic      [             NFIFO-1:0] inj_flip_data;
  logic      [             NFIFO-1:0] inj_flip_ctrl;
  logic                               tq_wr;
  logic      [               TPC-1:0] tq_inj_data;
  logic      [               TPC-1:0] tq_inj_ctrl;
  logic                               tq_perr_valid;
  logic                               tq_perr_ctrl;
  logic      [                   7:0] tq_perr_entry;
  logic                               tq_perr_take;
  logic                               tq_pend_r;
  logic                               space_hold;
  logic                               issue;
  logic      [                   1:0] blk_r;
  logic                               iss_vld_r;
  /* verilator lint_off UNUSEDSIGNAL */  // dep is used at the queue head only
  group_t                             iss_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [                   7:0] nz_r;
  logic      [       $clog2(S+1)-1:0] head_nz;
  mac_side_t                          mac_in;
  mac_side_t                          mac_out;
  acc_side_t                          acc_in;
  acc_side_t                          acc_out;
  logic                               mac_busy;
  logic                               acc_busy;

  assign bf16 = (i_layer.dtype == DT_BF16);
  assign int4 = i_layer.wt_int4;
  // FP8 operands come with dtype INT8 and without INT4 weights (the descriptor checks);
  // any other combination runs the dtype's packer.
  assign fp8  = i_layer.fp8 && !bf16 && !int4;

  // ------------------------------------------------------------ tile queue
  ri_bsch_tq #(
      .CFG(CFG),
      .H  (H),
      .KB (KB),
      .TDI(TDI),
      .TD (TD)
  ) u_tq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_int4      (int4),
      .i_bf16      (bf16),
      .i_fp8       (fp8),
      .i_tile_valid(i_tile_valid),
      .i_tile      (i_tile),
      .o_tile_ready(o_tile_ready),
      .o_head      (head),
      .o_head_valid(head_valid),
      .i_npop      (npop),
      .o_count     (tq_count),
      .i_bptr      (bk_ptr),
      .o_bhead     (bk_head),
      .o_bhead_ok  (bk_ok),
      .o_sl_valid  (sl_valid),
      .o_sl_ptr    (sl_ptr),
      .o_sl_off    (sl_off),
      .o_sl_jl     (sl_jl),
      .i_inj_data  (tq_inj_data),
      .i_inj_ctrl  (tq_inj_ctrl),
      .o_wr        (tq_wr),
      .o_perr_valid(tq_perr_valid),
      .o_perr_ctrl (tq_perr_ctrl),
      .o_perr_entry(tq_perr_entry),
      .i_perr_take (tq_perr_take),
      .o_empty     (tq_empty)
  );

  // ------------------------------------------------------------ scale records
  // INT4: a two-entry buffer (o_wsc_ready from its count register alone) holds records
  // ahead of their tiles; the packer that closes a gend segment takes the head. One even
  // parity bit per entry over the whole record, a data field (FIFO ID 30): a mismatch
  // poisons the record, and the take of a failing record reports ERR_FIFO_DATA
  // (ri_bsch_err); a failing head waits while an earlier record's report waits.
  // Injection: the next push (every push with inj_every) stores the bit
  // inverted, whichever field bit inj_mask names (one field).
  assign wq_push = i_wsc_valid && o_wsc_ready && !i_flush;

  if (32'(FID_BSCH_SCB) < FIFO_IDS) begin : g_wq_inj
    ri_fifo_inj #(
        .N   (1),
        .BASE(FID_BSCH_SCB)
    ) u_wq_inj (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_csr      (i_csr),
        .i_wr_data  (wq_push),
        .i_wr_ctrl  (wq_push),
        .o_flip_data(wq_flip_data),
        .o_flip_ctrl(wq_flip_ctrl),
        .o_inj_done (wq_inj_done)
    );
  end else begin : g_wq_noinj
    assign wq_flip_data = 1'b0;
    assign wq_flip_ctrl = 1'b0;
    assign wq_inj_done  = 1'b0;
  end

  ri_fifo #(
      .WIDTH ($bits(wsc_t) + 1),
      .DEPTH (WQ_DEPTH),
      .PARITY(1'b0)
  ) u_wq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_wsc_valid),
      .o_push_ready(o_wsc_ready),
      .i_push_data ({(^i_wsc) ^ wq_flip_data ^ wq_flip_ctrl, i_wsc}),
      .o_pop_valid (wq_valid),
      .i_pop_ready (wq_take),
      .o_pop_data  (wq_out),
      .o_count     (wq_count),
      .o_parity_err(wq_fifo_par)
  );

  always_comb begin
    wq_rec        = wsc_t'(wq_out[$bits(wsc_t)-1:0]);
    wq_rec.poison = wq_rec.poison || wq_perr;
  end
  assign wq_perr  = ^wq_out;
  assign wq_take  = i8_take || bf_take;
  // A failing record is offered to the packers only when no earlier record's report waits
  // (ri_bsch_err has one report register), so every failing take is reported; the
  // decision holds the closing group until the register has drained. Clean records and
  // error-free traffic are never held.
  assign wq_hold  = wq_pend && wq_perr;
  assign wq_offer = wq_valid && !wq_hold;

  // ------------------------------------------------------------ packers
  // Room for the group in stage B and the one decided this cycle. Only the packer of
  // the layer's element type runs; the other one sees no room and keeps its state.
  assign grp_room = (32'(gq_count) + 2 <= GQ_DEPTH);

  ri_bsch_pack #(
      .CFG(CFG),
      .TD (TD)
  ) u_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_head          (head),
      .i_head_valid    (head_valid),
      .o_npop          (i8_npop),
      .i_wsc_valid     (wq_offer),
      .i_wsc           (wq_rec),
      .o_wsc_take      (i8_take),
      .i_grp_room      (grp_room && !bf16 && !fp8),
      .o_grp_valid     (i8_valid),
      .o_grp           (i8_grp.grp),
      .o_grp_slot_valid(i8_grp.slot_valid),
      .o_grp_slot      (i8_grp.slot),
      .o_idle          (i8_idle)
  );
  assign i8_grp.dep = 1'b0;

  if (S == TILE_DIM) begin : g_bprod
    ri_bsch_bprod #(
        .CFG(CFG)
    ) u_bprod (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_flush         (i_flush),
        .i_head          (head[0]),
        .i_head_valid    (head_valid[0]),
        .o_npop          (bf_npop),
        .i_wsc_valid     (wq_offer),
        .i_wsc           (wq_rec),
        .o_wsc_take      (bf_take),
        .i_grp_room      (grp_room && bf16),
        .o_grp_valid     (bf_valid),
        .o_grp           (bf_grp.grp),
        .o_grp_dep       (bf_grp.dep),
        .o_grp_slot_valid(bf_grp.slot_valid),
        .o_grp_slot      (bf_grp.slot),
        .o_idle          (bf_idle)
    );
  end else begin : g_bquad
    ri_bsch_bquad #(
        .CFG(CFG)
    ) u_bquad (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_flush         (i_flush),
        .i_head          (head[1:0]),
        .i_head_valid    (head_valid[1:0]),
        .o_npop          (bf_npop),
        .i_wsc_valid     (wq_offer),
        .i_wsc           (wq_rec),
        .o_wsc_take      (bf_take),
        .i_grp_room      (grp_room && bf16),
        .o_grp_valid     (bf_valid),
        .o_grp           (bf_grp.grp),
        .o_grp_dep       (bf_grp.dep),
        .o_grp_slot_valid(bf_grp.slot_valid),
        .o_grp_slot      (bf_grp.slot),
        .o_idle          (bf_idle)
    );
  end

  if (FQUAD) begin : g_fquad
    ri_bsch_fquad #(
        .CFG(CFG),
        .H  (H),
        .TD (TD),
        .KB (KB)
    ) u_fquad (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_flush         (i_flush),
        .i_en            (fp8),
        .i_act_e5m2      (i_layer.act_e5m2),
        .i_wt_e5m2       (i_layer.wt_e5m2),
        .i_head          (head),
        .i_head_valid    (head_valid),
        .i_tcnt          (tq_count),
        .i_sl_valid      (sl_valid),
        .i_sl_ptr        (sl_ptr),
        .i_sl_off        (sl_off),
        .i_sl_jl         (sl_jl),
        .o_bptr          (bk_ptr),
        .i_bhead         (bk_head),
        .i_bhead_ok      (bk_ok),
        .o_npop          (f8_npop),
        .i_grp_room      (grp_room && fp8),
        .o_grp_valid     (f8_valid),
        .o_grp           (f8_grp.grp),
        .o_grp_dep       (f8_grp.dep),
        .o_grp_slot_valid(f8_grp.slot_valid),
        .o_grp_slot      (f8_grp.slot),
        .o_idle          (f8_idle)
    );
  end else begin : g_fhalf
    logic [NPW-1:0] fh_npop;
    /* verilator lint_off UNUSEDSIGNAL */  // no back stream at two FP8 slots
    logic           unused_back;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_back = ^{bk_head, bk_ok, sl_valid, sl_ptr, sl_off, sl_jl, tq_count};
    assign bk_ptr      = '0;

    ri_bsch_fhalf #(
        .CFG(CFG)
    ) u_fhalf (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_flush         (i_flush),
        .i_act_e5m2      (i_layer.act_e5m2),
        .i_wt_e5m2       (i_layer.wt_e5m2),
        .i_head          (head[0]),
        .i_head_valid    (head_valid[0]),
        .o_npop          (fh_npop),
        .i_grp_room      (grp_room && fp8),
        .o_grp_valid     (f8_valid),
        .o_grp           (f8_grp.grp),
        .o_grp_dep       (f8_grp.dep),
        .o_grp_slot_valid(f8_grp.slot_valid),
        .o_grp_slot      (f8_grp.slot),
        .o_idle          (f8_idle)
    );
    assign f8_npop = (TDW + 1)'(fh_npop);
  end

  // Only the packer of the layer's operand type pops tiles and closes groups.
  always_comb begin
    if (bf16) begin
      npop   = (TDW + 1)'(bf_npop);
      pk_grp = bf_grp;
    end else if (fp8) begin
      npop   = f8_npop;
      pk_grp = f8_grp;
    end else begin
      npop   = i8_npop;
      pk_grp = i8_grp;
    end
  end
  assign pk_grp_valid = i8_valid || bf_valid || f8_valid;

  // ------------------------------------------------------------ parity injection
  // FIFO IDs 13 (group queue) and 14 (tile queue): the next write (every write with
  // inj_every) stores the parity of the data field (field bit inj_fifo_ctrl 0) or of the
  // control field (1) inverted. A tile-queue write is the cycle's tiles: a single shot
  // goes to its first tile, inj_every to all of them.
  assign gq_push      = pk_grp_valid && gq_push_ready && !i_flush;
  assign inj_wr[F_GQ] = gq_push;
  assign inj_wr[F_TQ] = tq_wr;

  ri_fifo_inj #(
      .N   (NFIFO),
      .BASE(FID_BSCH_GQ)
  ) u_inj (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_csr      (i_csr),
      .i_wr_data  (inj_wr),
      .i_wr_ctrl  (inj_wr),
      .o_flip_data(inj_flip_data),
      .o_flip_ctrl(inj_flip_ctrl),
      .o_inj_done (gq_inj_done)
  );

  assign o_inj_done = gq_inj_done || wq_inj_done;

  always_comb begin
    for (int k = 0; k < TPC; k++) begin
      tq_inj_data[k] = inj_flip_data[F_TQ] && (k == 0 || i_csr.inj_every);
      tq_inj_ctrl[k] = inj_flip_ctrl[F_TQ] && (k == 0 || i_csr.inj_every);
    end
  end

  // ------------------------------------------------------------ group queue
  ri_bsch_gq #(
      .CFG  (CFG),
      .DEPTH(GQ_DEPTH)
  ) u_gq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_int4      (int4),
      .i_push_valid(pk_grp_valid),
      .o_push_ready(gq_push_ready),
      .i_grp       (pk_grp.grp),
      .i_dep       (pk_grp.dep),
      .i_slot_valid(pk_grp.slot_valid),
      .i_slot      (pk_grp.slot),
      .i_flip_ctrl (inj_flip_ctrl[F_GQ]),
      .i_flip_data (inj_flip_data[F_GQ]),
      .o_valid     (gq_valid),
      .i_pop       (issue),
      .o_grp       (gq_head.grp),
      .o_dep       (gq_head.dep),
      .o_slot_valid(gq_head.slot_valid),
      .o_slot      (gq_head.slot),
      .o_count     (gq_count),
      .o_ctrl_err  (gq_ctrl_err),
      .o_data_err  (gq_data_err)
  );

  // ------------------------------------------------------------ issue (t0)
  // FP32 spacing, and INT4 spacing after a gend group of the same bank and entry: a group
  // marked dep waits one cycle when the group before it (its predecessor in the queue)
  // issued in the previous cycle.
  assign space_hold = gq_head.dep && iss_vld_r;
  assign issue = gq_valid && i_win_full[gq_head.grp.buf_id] && !blk_r[gq_head.grp.buf_id] &&
      !space_hold && !i_acc_hold;

  // After the job_last group of a buffer, wait for the window to release it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      blk_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (issue && gq_head.grp.job_last && gq_head.grp.buf_id == 1'(b)) begin
          blk_r[b] <= 1'b1;
        end else if (!i_win_full[b]) begin
          blk_r[b] <= 1'b0;
        end
      end
    end
  end

  // Record statistic: one count per valid slot, that is per INT8 weight or per BF16 or
  // FP8 product (a BF16 or FP8 slot sets one slot valid bit).
  ri_popcount #(
      .WIDTH(S)
  ) u_nz (
      .i_data (gq_head.slot_valid),
      .o_count(head_nz)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      iss_vld_r <= 1'b0;
      nz_r      <= '0;
    end else begin
      iss_vld_r <= issue;
      nz_r      <= issue ? 8'(head_nz) : '0;
    end
  end

  // A data-field parity error poisons every weight of the group and, on a gend group,
  // its scale record.
  always_ff @(posedge i_clk) begin
    if (issue) begin
      iss_r               <= gq_head;
      iss_r.grp.sc_poison <= gq_head.grp.sc_poison || (gq_data_err && gq_head.grp.gend);
      for (int s = 0; s < S; s++) begin
        iss_r.slot[s].poison <= gq_head.slot[s].poison || gq_data_err;
      end
    end
  end

  assign o_sel_valid = iss_vld_r;
  assign o_sel_grp   = iss_r.grp;
  always_comb begin
    for (int s = 0; s < S; s++) begin
      o_sel_kcol[s] = {iss_r.slot[s].tcol[KW-3:0], iss_r.slot[s].col};
    end
  end
  assign o_nz_slots = nz_r;

  // ------------------------------------------------------------ delay lines
  always_comb begin
    mac_in.dtype      = iss_r.grp.dtype;
    mac_in.slot_valid = iss_r.slot_valid;
    acc_in.grp        = iss_r.grp;
    acc_in.slot_valid = iss_r.slot_valid;
    for (int s = 0; s < S; s++) begin
      mac_in.wt[s]      = iss_r.slot[s].wt;
      mac_in.wpoison[s] = iss_r.slot[s].poison;
      acc_in.row[s]     = iss_r.slot[s].row;
    end
  end

  ri_bsch_dly #(
      .WIDTH($bits(mac_side_t)),
      .DEPTH(MAC_D)
  ) u_mac_dly (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(iss_vld_r),
      .i_data (mac_in),
      .o_valid(o_mac_valid),
      .o_data (mac_out),
      .o_busy (mac_busy)
  );

  ri_bsch_dly #(
      .WIDTH($bits(acc_side_t)),
      .DEPTH(ACC_D)
  ) u_acc_dly (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(iss_vld_r),
      .i_data (acc_in),
      .o_valid(o_acc_valid),
      .o_data (acc_out),
      .o_busy (acc_busy)
  );

  assign o_mac_dtype      = mac_out.dtype;
  assign o_mac_slot_valid = o_mac_valid ? mac_out.slot_valid : '0;
  assign o_mac_wt         = mac_out.wt;
  assign o_mac_wpoison    = mac_out.wpoison;
  assign o_acc_grp        = acc_out.grp;
  assign o_acc_slot_valid = o_acc_valid ? acc_out.slot_valid : '0;
  assign o_acc_row        = acc_out.row;

  // ------------------------------------------------------------ errors and status
  ri_bsch_err u_err (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_gq_ctrl (gq_ctrl_err),
      .i_gq_data (gq_data_err),
      .i_gq_entry(gq_head.grp.entry),
      .i_tq_valid(tq_perr_valid),
      .i_tq_ctrl (tq_perr_ctrl),
      .i_tq_entry(tq_perr_entry),
      .o_tq_take (tq_perr_take),
      .i_wq_err  (wq_take && wq_perr),
      .i_wq_entry(wq_rec.entry),
      .o_err     (o_err),
      .o_pend    (tq_pend_r),
      .o_wq_pend (wq_pend)
  );

  assign o_idle = tq_empty && i8_idle && bf_idle && f8_idle && !gq_valid && !iss_vld_r &&
      !mac_busy && !acc_busy && !tq_pend_r && !wq_pend && !wq_valid;

  // ------------------------------------------------------------ parameter checks
  if (FID_BSCH_TQ != FID_BSCH_GQ + 1) begin : g_fid_check
    $error("ri_bsch_top: the tile queue's FIFO ID must follow the group queue's");
  end
  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("ri_bsch_top: unsupported configuration");
  end
  if (KW < 3 || KW > 6) begin : g_kw_check
    $error("ri_bsch_top: window column width must be 3..6 bits");
  end
  if (S > 255) begin : g_nz_check
    $error("ri_bsch_top: o_nz_slots cannot count NUM_SLOTS");
  end
  if (S != TILE_DIM && S != 2 * TILE_ELEMS) begin : g_bf16_check
    $error("ri_bsch_top: BF16 packing is defined for 4 slots (one product) or 32 (two quads)");
  end

`ifndef SYNTHESIS
  a_gq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pk_grp_valid |-> gq_push_ready)
  else $error("ri_bsch_top: group queue overflow");
  a_one_packer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i8_valid, bf_valid, f8_valid}))
  else $error("ri_bsch_top: two packers closed a group");
  a_one_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sel_valid |-> $past(issue))
  else $error("ri_bsch_top: more than one group issued per cycle");
  a_slots_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sel_valid && !o_sel_grp.dtype && !o_sel_grp.fp8) |->
      ((iss_r.slot_valid & (iss_r.slot_valid + 1'b1)) == '0))
  else $error("ri_bsch_top: INT8 group slots not valid as a prefix");
  a_marker_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sel_valid |->
      (o_sel_grp.marker == (iss_r.slot_valid == '0)))
  else $error("ri_bsch_top: marker group with slots, or empty group without marker");
  a_win_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> i_win_full[gq_head.grp.buf_id])
  else $error("ri_bsch_top: group issued without a full window buffer");
  logic [1:0] win_full_d;
  always_ff @(posedge i_clk) begin
    win_full_d <= i_win_full;
  end
  a_sel_after_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sel_valid |->
      win_full_d[o_sel_grp.buf_id])
  else $error("ri_bsch_top: select stage without a full window buffer");
  a_mac_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_sel_valid |-> ##MAC_D (o_mac_valid && o_mac_slot_valid == $past(
      iss_r.slot_valid, MAC_D
  )))
  else $error("ri_bsch_top: weights not aligned with the window select");
  a_acc_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_sel_valid |-> ##ACC_D (o_acc_valid && o_acc_grp == $past(
      o_sel_grp, ACC_D
  ) && o_acc_slot_valid == $past(
      iss_r.slot_valid, ACC_D
  )))
  else $error("ri_bsch_top: row tags not aligned with the products");
  a_mac_only_after_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mac_valid |-> $past(
      o_sel_valid, MAC_D
  ))
  else $error("ri_bsch_top: weights without a select");
  a_bf16_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_sel_valid && o_sel_grp.dtype) |->
      ((iss_r.slot_valid & ~S'({(S / TILE_DIM) {4'b0001}})) == '0))
  else $error("ri_bsch_top: BF16 slot on an index other than 4j");
  a_fp32_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (issue && gq_head.dep) |-> !iss_vld_r)
  else $error("ri_bsch_top: two quad sums of one accumulator in consecutive cycles");
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i8_take && bf_take))
  else $error("ri_bsch_top: both packers took a scale record");
  a_wq_inj_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(gq_inj_done && wq_inj_done))
  else $error("ri_bsch_top: two injection hooks applied a shot in one cycle");
  a_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_take |-> wq_valid)
  else $error("ri_bsch_top: scale record taken while none is held");
  a_take_rep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wq_take && wq_perr) |-> !wq_pend)
  else $error("ri_bsch_top: failing scale record taken while a record report waits");
  // INT4 spacing (dataflow chapter, Weight groups): no group of a (bank, entry) in the
  // cycle after a gend group of that (bank, entry).
  logic       sel_prev_gend;
  logic       sel_prev_bank;
  logic [7:0] sel_prev_entry;
  always_ff @(posedge i_clk) begin
    sel_prev_gend  <= o_sel_valid && o_sel_grp.gend && !i_flush;
    sel_prev_bank  <= o_sel_grp.bank;
    sel_prev_entry <= o_sel_grp.entry;
  end
  a_int4_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_sel_valid && sel_prev_gend) |->
      (sel_prev_bank != o_sel_grp.bank || sel_prev_entry != o_sel_grp.entry))
  else $error("ri_bsch_top: a group of an entry in the cycle after its gend group");
  a_int4_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sel_valid |->
      (o_sel_grp.int4 == int4 && (int4 || (!o_sel_grp.gend && o_sel_grp.scale == '0 &&
      !o_sel_grp.sc_poison))))
  else $error("ri_bsch_top: INT4 group fields on a layer without INT4 weights");
  a_int8_no_bpos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sel_valid && !o_sel_grp.dtype && (!o_sel_grp.fp8 || FQUAD)) |->
      (o_sel_grp.bpos == '0 && !o_sel_grp.qlast))
  else $error("ri_bsch_top: bpos or qlast on an INT8 or Vision-inference FP8 group");
  // FP8 (dataflow chapter, Slot grouping (FP8)): FP8 slot j on index 2j, dtype INT8, the
  // fields on every group of an FP8 layer (marker groups too) and on no other; Sensor-hub
  // halves start at an even position.
  a_fp8_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_sel_valid && o_sel_grp.fp8) |->
      ((iss_r.slot_valid & ~S'({(S / 2) {2'b01}})) == '0 && o_sel_grp.dtype == DT_INT8 &&
       !o_sel_grp.bpos[0]))
  else $error("ri_bsch_top: FP8 slot on an odd index, FP8 with BF16, or an odd half");
  a_fp8_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sel_valid |->
      (o_sel_grp.fp8 == fp8 && (fp8 || (!o_sel_grp.act_e5m2 && !o_sel_grp.wt_e5m2)) &&
       (!fp8 || (o_sel_grp.act_e5m2 == i_layer.act_e5m2 &&
                 o_sel_grp.wt_e5m2 == i_layer.wt_e5m2))))
  else $error("ri_bsch_top: FP8 group fields disagree with the layer");
`endif

endmodule
