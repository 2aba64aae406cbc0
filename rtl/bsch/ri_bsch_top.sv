// ri_bsch_top: bitmap scheduler. Priority encoders turn each tile header into its ordered
// (row, column) non-zeros; the slot packer fills NUM_SLOTS slots per cycle from successive
// tiles of one segment, closing a group only when full or at the segment end. A group is
// issued (t0) only when its window buffer is full; the select output goes to the window
// at t0, weights to the MAC array at t0 + AWIN_SEL_LAT, row tags and group information to
// the accumulator at t0 + AWIN_SEL_LAT + MAC_LAT through matched delay lines.
// Pipeline: encoders (I) -> tile queue -> decision (A) -> slot select (B) -> group queue
// (GQ_DEPTH, parity) -> issue register (t0) -> delay lines. A group of job_last frees
// its window buffer downstream; no later group of that buffer issues until the window
// has dropped i_win_full for it (the refilled buffer). A parity error on a popped group
// is reported as a control-FIFO error (the group still issues; the command aborts).
// Handshakes: tile bundle prefix-valid, o_tile_ready takes every valid tile. Nothing
// after the issue register stalls.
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
    /* verilator lint_on UNUSEDSIGNAL */
    // tile bundle from the weight stream decoder
    input  logic     [TPC-1:0]         i_tile_valid,
    input  tile_t    [TPC-1:0]         i_tile,
    output logic                       o_tile_ready,
    // window buffer status
    input  logic     [    1:0]         i_win_full,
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
    output err_evt_t                   o_err
);

  localparam int unsigned GQ_DEPTH = 4;
  localparam int unsigned MAC_D = AWIN_SEL_LAT;
  localparam int unsigned ACC_D = AWIN_SEL_LAT + MAC_LAT;

  typedef struct packed {
    grp_t          grp;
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
  logic                               pk_grp_valid;
  group_t                             pk_grp;
  logic                               pk_idle;
  logic                               grp_room;
  logic                               gq_push_ready;
  logic                               gq_valid;
  group_t                             gq_head;
  logic      [$clog2(GQ_DEPTH+1)-1:0] gq_count;
  logic                               gq_par_err;
  logic                               issue;
  logic      [                   1:0] blk_r;
  logic                               iss_vld_r;
  group_t                             iss_r;
  logic      [                   7:0] nz_r;
  logic      [       $clog2(S+1)-1:0] head_nz;
  mac_side_t                          mac_in;
  mac_side_t                          mac_out;
  acc_side_t                          acc_in;
  acc_side_t                          acc_out;
  logic                               mac_busy;
  logic                               acc_busy;
  err_evt_t                           err_r;

  // ------------------------------------------------------------ packer
  ri_bsch_pack #(
      .CFG(CFG)
  ) u_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_dtype         (i_layer.dtype),
      .i_tile_valid    (i_tile_valid),
      .i_tile          (i_tile),
      .o_tile_ready    (o_tile_ready),
      .i_grp_room      (grp_room),
      .o_grp_valid     (pk_grp_valid),
      .o_grp           (pk_grp.grp),
      .o_grp_slot_valid(pk_grp.slot_valid),
      .o_grp_slot      (pk_grp.slot),
      .o_idle          (pk_idle)
  );

  // ------------------------------------------------------------ group queue
  // Room for the group in stage B and the one decided this cycle.
  assign grp_room = (32'(gq_count) + 2 <= GQ_DEPTH);

  ri_fifo #(
      .WIDTH ($bits(group_t)),
      .DEPTH (GQ_DEPTH),
      .PARITY(1'b1)
  ) u_gq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(pk_grp_valid),
      .o_push_ready(gq_push_ready),
      .i_push_data (pk_grp),
      .o_pop_valid (gq_valid),
      .i_pop_ready (issue),
      .o_pop_data  (gq_head),
      .o_count     (gq_count),
      .o_parity_err(gq_par_err)
  );

  // ------------------------------------------------------------ issue (t0)
  assign issue = gq_valid && i_win_full[gq_head.grp.buf_id] && !blk_r[gq_head.grp.buf_id];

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

  always_ff @(posedge i_clk) begin
    if (issue) begin
      iss_r <= gq_head;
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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      err_r.valid <= 1'b0;
    end else begin
      err_r.valid <= gq_par_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gq_par_err) begin
      err_r.cls  <= ERR_FIFO_CTRL;
      err_r.src  <= SRC_BSCH;
      err_r.addr <= '0;
      err_r.info <= 32'(gq_head.grp.entry);
    end
  end

  assign o_err  = err_r;
  assign o_idle = pk_idle && !gq_valid && !iss_vld_r && !mac_busy && !acc_busy;

  // ------------------------------------------------------------ parameter checks
  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("ri_bsch_top: unsupported configuration");
  end
  if (KW < 3 || KW > 6) begin : g_kw_check
    $error("ri_bsch_top: window column width must be 3..6 bits");
  end
  if (S > 255) begin : g_nz_check
    $error("ri_bsch_top: o_nz_slots cannot count NUM_SLOTS");
  end

`ifndef SYNTHESIS
  a_tile_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_tile_valid & (i_tile_valid + 1'b1)) == '0))
  else $error("ri_bsch_top: tile bundle not prefix-valid");
  a_gq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pk_grp_valid |-> gq_push_ready)
  else $error("ri_bsch_top: group queue overflow");
  a_one_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sel_valid |-> $past(issue))
  else $error("ri_bsch_top: more than one group issued per cycle");
  a_slots_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sel_valid |->
      ((iss_r.slot_valid & (iss_r.slot_valid + 1'b1)) == '0))
  else $error("ri_bsch_top: group slots not valid as a prefix");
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
  a_int8_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sel_valid |->
      o_sel_grp.dtype == DT_INT8)
  else $error("ri_bsch_top: BF16 slot packing is not implemented");
`endif

endmodule
