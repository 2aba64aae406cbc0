// ri_wsd_top: weight stream decoder. Per weight job, walks the block-row cursors of the
// pass (reset from the pointers at pg_first at no cycle cost), reads headers and column
// indices on the metadata port and values on the two value ports, runs the format checks
// and delivers up to WSD_TPC tiles per cycle in stream order through a tile queue at
// least four tiles deep (K-slice layer.ks_cols; INT8, BF16 or INT4 values). INT4 group
// ends (gend jobs): a scale record per group-end tile, read on the metadata port, leaves
// in tile order through the scale-record queue (o_wsc_*, valid/ready, FIFO ID 29) no later
// than its tile. Tile bundle: o_tile_valid is a prefix mask; i_tile_ready takes
// every valid tile of the bundle. Scratchpad reads return SPM_RD_LAT cycles after grant.
// Pipeline: walker (job, base table, cursor read) -> segment queue -> metadata fetch
// (NMB buffers; headers on the metadata port, column indices on idle value-port cycles)
// -> tile decoder (checks, bundles) -> value fetch and realignment (NBQ slots) -> tile
// queue. The first failed check is reported on o_err (one cycle) and
// stops the decoder until i_flush; i_flush drops every job, segment, bundle and tile and
// drops the responses of reads issued before it. Every scratchpad request (metadata and
// both value ports) leaves from a request register. Parity with injection (i_csr, FIFO
// IDs 3..10: tile queue, value slots, segment queue, metadata buffers, metadata and
// value read tags, port owner queues, cursor tables; ID 29 the scale-record queue; IDs
// 34, 35 the cursor valid bits and epoch, CTRL_PAR, fatal): FIFO_CTRL halts like a format
// error, FIFO_DATA poisons the tiles or record concerned; o_inj_done pulses per shot.
module ri_wsd_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_wsd_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA = spm_waddr_w(CFG),
    localparam int unsigned TPC = CFG.WSD_TPC
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  layer_t                        i_layer,
    // next command: its base table is loaded ahead (while i_pre_valid, from the register)
    input  logic                          i_pre_valid,        // the next command follows
    input  layer_t                        i_pre_layer,        // its layer
    // registers: error injection (INJ_FIFO, FIFO IDs 3..10, 29, 34, 35)
    /* verilator lint_off UNUSEDSIGNAL */  // injection fields only
    input  csr_t                          i_csr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_inj_done,         // single-shot injection applied
    // weight jobs
    input  logic                          i_job_valid,
    output logic                          o_job_ready,
    input  wsd_job_t                      i_job,
    // scratchpad metadata port
    output logic                          o_meta_valid,
    input  logic                          i_meta_ready,
    output logic     [  WA-1:0]           o_meta_addr,
    input  logic                          i_meta_rsp_valid,
    input  logic     [  WB-1:0]           i_meta_rsp_data,
    input  logic     [NSUB-1:0]           i_meta_rsp_poison,
    // scratchpad value ports (two words per cycle)
    output logic     [     1:0]           o_val_valid,
    input  logic     [     1:0]           i_val_ready,
    output logic     [     1:0][  WA-1:0] o_val_addr,
    input  logic     [     1:0]           i_val_rsp_valid,
    input  logic     [     1:0][  WB-1:0] i_val_rsp_data,
    input  logic     [     1:0][NSUB-1:0] i_val_rsp_poison,
    // tile bundle to the bitmap scheduler
    output logic     [ TPC-1:0]           o_tile_valid,
    output tile_t    [ TPC-1:0]           o_tile,
    input  logic                          i_tile_ready,
    // INT4 scale records to the bitmap scheduler (one per group-end tile, in tile order)
    output logic                          o_wsc_valid,
    output wsc_t                          o_wsc,
    input  logic                          i_wsc_ready,
    // control
    input  logic                          i_flush,
    output logic                          o_idle,
    output err_evt_t                      o_err
);

  localparam int unsigned WBY = WB / 8;
  localparam int unsigned WBYW = $clog2(WBY);
  localparam int unsigned KS = kslice_cols(CFG);
  localparam int unsigned HW = (WBY - 4 + 4 * KS + WBY - 1) / WBY;
  localparam int unsigned CW = (WBY - 2 + 2 * KS + WBY - 1) / WBY;
  // Tile queue: at least four tiles and two bundles (8 Vision-inference, 4 Sensor-hub).
  localparam int unsigned TQ_DEPTH = (TPC > 2) ? 8 : 4;
  // Scale-record queue: a record is pushed when the tile decoder emits its group-end tile
  // and popped when the scheduler closes that tile's segment, so it holds at most one
  // record per tile (1-tile segments) between the two: the value slots (one bundle each,
  // ri_wsd_val), the window-stage register, the tile queue, and in the scheduler the
  // input stage (TPC tiles), its tile queue (BSCH_TD, ri_bsch_tq) and its group queue.
  // 41 records at Vision-inference, 23 at Sensor-hub: the decoder never waits for room.
  localparam int unsigned VAL_SLOTS = (TPC > 2) ? 8 : 4;
  localparam int unsigned BSCH_TD = 1 << $clog2(3 * TPC + 2);
  localparam int unsigned BSCH_GQ = 4;
  localparam int unsigned SCQ_DEPTH = VAL_SLOTS + 1 + TQ_DEPTH + TPC + BSCH_TD + BSCH_GQ;

  // ------------------------------------------------------------ interconnect
  logic                                            halt_r;
  err_evt_t                                        err_r;
  wsd_ferr_t                                       walk_err;
  wsd_ferr_t                                       tdec_err;
  wsd_ferr_t                                       first_err;
  logic                                            ld_req_valid;
  logic                                            ld_req_ready;
  wsd_ld_tag_t                                     ld_req_tag;
  logic                                            ld_rsp_valid;
  wsd_ld_tag_t                                     ld_rsp_tag;
  logic        [                 WB-1:0]           ld_rsp_data;
  logic        [               NSUB-1:0]           ld_rsp_poison;
  logic                                            seg_valid;
  logic                                            seg_ready;
  wsd_seg_t                                        seg;
  logic                                            wb_valid;
  wsd_wb_t                                         wb;
  logic                                            mseg_valid;
  wsd_seg_t                                        mseg;
  logic        [                 HW-1:0][  WB-1:0] mseg_hdr;
  logic        [                 HW-1:0][NSUB-1:0] mseg_hpois;
  logic        [                 CW-1:0][  WB-1:0] mseg_col;
  logic        [                 CW-1:0][NSUB-1:0] mseg_cpois;
  logic        [               WBYW-3:0]           mseg_hoff;
  logic        [               WBYW-2:0]           mseg_coff;
  logic                                            mseg_pop;
  logic                                            bnd_valid;
  logic                                            bnd_ready;
  wsd_bhdr_t                                       bnd_hdr;
  logic        [                TPC-1:0]           bnd_vmask;
  wsd_btile_t  [                TPC-1:0]           bnd_tiles;
  logic        [                TPC-1:0]           tp_mask;
  tile_t       [                TPC-1:0]           tp_tiles;
  logic                                            tp_ready;
  logic        [                TPC-1:0]           tq_valid;
  logic        [ $clog2(TQ_DEPTH+1)-1:0]           tq_count;
  logic                                            walk_idle;
  logic                                            meta_idle;
  logic                                            tdec_idle;
  logic                                            val_idle;
  logic                                            mux_idle;
  logic                                            col_valid;
  logic                                            col_ready;
  logic        [                 WA-1:0]           col_addr;
  wsd_ctag_t                                       col_tag;
  logic        [                    1:0]           col_rsp_valid;
  wsd_ctag_t   [                    1:0]           col_rsp_tag;
  logic        [                    1:0]           v_valid;
  logic        [                    1:0]           v_ready;
  logic        [                    1:0][  WA-1:0] v_addr;
  logic        [                    1:0]           v_rsp_valid;
  logic        [                TPC-1:0]           tq_dperr;
  logic        [                TPC-1:0]           tq_cperr;
  tile_t       [                TPC-1:0]           tq_tiles;
  logic                                            val_perr_data;
  logic                                            val_perr_ctrl;
  logic                                            seg_par;
  logic                                            val_wr_data;
  logic                                            val_wr_ctrl;
  logic                                            mseg_use;
  logic        [           SUB_BITS-1:0]           mseg_sc;
  logic                                            mseg_scp;
  logic                                            sc_push;
  logic                                            sc_ready;
  wsc_t                                            sc_rec;
  logic                                            scq_valid;
  wsc_t                                            scq_rec;
  logic                                            scq_dperr;
  logic                                            scq_cperr;
  logic        [$clog2(SCQ_DEPTH+1)-1:0]           scq_count;
  logic                                            scq_flip_data;
  logic                                            scq_flip_ctrl;
  logic                                            scq_inj_done;
  logic                                            fid_inj_done;
  // Parity-protected storage, index i = FIFO ID FID_WSD_TQ + i (ri_fifo_inj).
  localparam int unsigned NFID = 8;
  localparam int unsigned F_TQ = 0;  // tile queue (data and control)
  localparam int unsigned F_VAL = 1;  // value slots (data and control)
  localparam int unsigned F_SEG = 2;  // segment queue and in-flight list
  localparam int unsigned F_META = 3;  // metadata buffers
  localparam int unsigned F_MTAG = 4;  // metadata read tags
  localparam int unsigned F_VTAG = 5;  // value read tags
  localparam int unsigned F_OWN = 6;  // port owner queues
  localparam int unsigned F_CUR = 7;  // cursor tables
  logic   [NFID-1:0] fid_wr_data;
  logic   [NFID-1:0] fid_wr_ctrl;
  logic   [NFID-1:0] fid_flip_data;
  logic   [NFID-1:0] fid_flip_ctrl;
  logic   [NFID-1:0] fid_flip;  // either field (one-field storage)
  logic   [NFID-1:0] fid_wr;  // one-field storage written
  logic   [NFID-1:0] fid_perr;  // control-field errors of one-field storage
  // Walker control state with parity: index 0 the cursor valid bits (FID_WSD_CURV), 1
  // the epoch (FID_WSD_EPOCH); one field each.
  logic   [     1:0] st_wr;
  logic   [     1:0] st_flip_data;
  logic   [     1:0] st_flip_ctrl;
  logic   [     1:0] st_flip;
  logic              st_perr;
  logic              st_inj_done;

  // ------------------------------------------------------------ layer register
  // The layer changes only when the command processor dispatches a command, and jobs
  // are offered from the cycle after at the earliest (they pass the loop nest's job
  // queue), so a registered copy is current for every job. It keeps the layer input off
  // the decoder's check and address paths (input to register only).
  // A ks_cols of zero (a layer source that does not set the field) selects the element
  // type's full K-slice (WIN_CH/4 tile columns INT8, WIN_CH/8 BF16).
  layer_t            layer_r;

  always_ff @(posedge i_clk) begin
    layer_r <= i_layer;
    if (i_layer.ks_cols == '0) begin
      layer_r.ks_cols <= (i_layer.dtype == DT_BF16) ? 5'(KS / 2) : 5'(KS);
    end
  end

  // ------------------------------------------------------------ cursor walker
  ri_wsd_walker #(
      .CFG(CFG)
  ) u_walker (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_layer        (layer_r),
      .i_flush        (i_flush),
      .i_halt         (halt_r),
      .i_pre_valid    (i_pre_valid),
      .i_pre_layer    (i_pre_layer),
      .i_job_valid    (i_job_valid),
      .o_job_ready    (o_job_ready),
      .i_job          (i_job),
      .o_ld_req_valid (ld_req_valid),
      .i_ld_req_ready (ld_req_ready),
      .o_ld_req_tag   (ld_req_tag),
      .i_ld_rsp_valid (ld_rsp_valid),
      .i_ld_rsp_tag   (ld_rsp_tag),
      .i_ld_rsp_data  (ld_rsp_data),
      .i_ld_rsp_poison(ld_rsp_poison),
      .o_seg_valid    (seg_valid),
      .i_seg_ready    (seg_ready),
      .o_seg          (seg),
      .o_seg_par      (seg_par),
      .i_wb_valid     (wb_valid),
      .i_wb           (wb),
      .o_err          (walk_err),
      .i_inj_seg      (fid_flip[F_SEG]),
      .o_wr_seg       (fid_wr[F_SEG]),
      .o_perr_seg     (fid_perr[F_SEG]),
      .i_inj_cur      (fid_flip[F_CUR]),
      .o_wr_cur       (fid_wr[F_CUR]),
      .o_perr_cur     (fid_perr[F_CUR]),
      .i_inj_curv     (st_flip[0]),
      .o_wr_curv      (st_wr[0]),
      .i_inj_epoch    (st_flip[1]),
      .o_wr_epoch     (st_wr[1]),
      .o_perr_state   (st_perr),
      .o_idle         (walk_idle)
  );

  // ------------------------------------------------------------ metadata fetch
  ri_wsd_meta #(
      .CFG(CFG)
  ) u_meta (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_layer          (layer_r),
      .i_flush          (i_flush),
      .i_halt           (halt_r),
      .i_seg_valid      (seg_valid),
      .o_seg_ready      (seg_ready),
      .i_seg            (seg),
      .i_seg_par        (seg_par),
      .i_ld_req_valid   (ld_req_valid),
      .o_ld_req_ready   (ld_req_ready),
      .i_ld_req_tag     (ld_req_tag),
      .o_ld_rsp_valid   (ld_rsp_valid),
      .o_ld_rsp_tag     (ld_rsp_tag),
      .o_ld_rsp_data    (ld_rsp_data),
      .o_ld_rsp_poison  (ld_rsp_poison),
      .o_meta_valid     (o_meta_valid),
      .i_meta_ready     (i_meta_ready),
      .o_meta_addr      (o_meta_addr),
      .i_meta_rsp_valid (i_meta_rsp_valid),
      .i_meta_rsp_data  (i_meta_rsp_data),
      .i_meta_rsp_poison(i_meta_rsp_poison),
      .o_col_valid      (col_valid),
      .i_col_ready      (col_ready),
      .o_col_addr       (col_addr),
      .o_col_tag        (col_tag),
      .i_col_rsp_valid  (col_rsp_valid),
      .i_col_rsp_tag    (col_rsp_tag),
      .i_col_rsp_data   (i_val_rsp_data),
      .i_col_rsp_poison (i_val_rsp_poison),
      .o_mseg_valid     (mseg_valid),
      .o_mseg           (mseg),
      .o_mseg_hdr       (mseg_hdr),
      .o_mseg_hpois     (mseg_hpois),
      .o_mseg_col       (mseg_col),
      .o_mseg_cpois     (mseg_cpois),
      .o_mseg_hoff      (mseg_hoff),
      .o_mseg_coff      (mseg_coff),
      .o_mseg_sc        (mseg_sc),
      .o_mseg_scp       (mseg_scp),
      .i_mseg_pop       (mseg_pop),
      .i_mseg_use       (mseg_use),
      .i_inj_meta       (fid_flip[F_META]),
      .o_wr_meta        (fid_wr[F_META]),
      .o_perr_meta      (fid_perr[F_META]),
      .i_inj_tag        (fid_flip[F_MTAG]),
      .o_wr_tag         (fid_wr[F_MTAG]),
      .o_perr_tag       (fid_perr[F_MTAG]),
      .o_idle           (meta_idle)
  );

  // ------------------------------------------------------------ tile decoder
  ri_wsd_tdec #(
      .CFG(CFG)
  ) u_tdec (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_layer     (layer_r),
      .i_flush     (i_flush),
      .i_halt      (halt_r),
      .i_mseg_valid(mseg_valid),
      .i_mseg      (mseg),
      .i_mseg_hdr  (mseg_hdr),
      .i_mseg_hpois(mseg_hpois),
      .i_mseg_col  (mseg_col),
      .i_mseg_cpois(mseg_cpois),
      .i_mseg_hoff (mseg_hoff),
      .i_mseg_coff (mseg_coff),
      .i_mseg_sc   (mseg_sc),
      .i_mseg_scp  (mseg_scp),
      .o_mseg_pop  (mseg_pop),
      .o_mseg_use  (mseg_use),
      .o_bnd_valid (bnd_valid),
      .i_bnd_ready (bnd_ready),
      .o_bnd_hdr   (bnd_hdr),
      .o_bnd_vmask (bnd_vmask),
      .o_bnd_tiles (bnd_tiles),
      .o_sc_push   (sc_push),
      .i_sc_ready  (sc_ready),
      .o_sc        (sc_rec),
      .o_wb_valid  (wb_valid),
      .o_wb        (wb),
      .o_err       (tdec_err),
      .o_idle      (tdec_idle)
  );

  // ------------------------------------------------------------ value fetch
  ri_wsd_val #(
      .CFG(CFG)
  ) u_val (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_layer         (layer_r),
      .i_flush         (i_flush),
      .i_halt          (halt_r),
      .i_bnd_valid     (bnd_valid),
      .o_bnd_ready     (bnd_ready),
      .i_bnd_hdr       (bnd_hdr),
      .i_bnd_vmask     (bnd_vmask),
      .i_bnd_tiles     (bnd_tiles),
      .o_val_valid     (v_valid),
      .i_val_ready     (v_ready),
      .o_val_addr      (v_addr),
      .i_val_rsp_valid (v_rsp_valid),
      .i_val_rsp_data  (i_val_rsp_data),
      .i_val_rsp_poison(i_val_rsp_poison),
      .o_tp_mask       (tp_mask),
      .o_tp_tiles      (tp_tiles),
      .i_tp_ready      (tp_ready),
      .i_inj_data      (fid_flip_data[F_VAL]),
      .i_inj_ctrl      (fid_flip_ctrl[F_VAL]),
      .o_wr_data       (val_wr_data),
      .o_wr_ctrl       (val_wr_ctrl),
      .o_perr_data     (val_perr_data),
      .o_perr_ctrl     (val_perr_ctrl),
      .i_inj_tag       (fid_flip[F_VTAG]),
      .o_wr_tag        (fid_wr[F_VTAG]),
      .o_perr_tag      (fid_perr[F_VTAG]),
      .o_idle          (val_idle)
  );

  // ------------------------------------------------------------ value port sharing
  ri_wsd_rdmux #(
      .CFG(CFG)
  ) u_rdmux (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_v_valid    (v_valid),
      .o_v_ready    (v_ready),
      .i_v_addr     (v_addr),
      .o_v_rsp_valid(v_rsp_valid),
      .i_c_valid    (col_valid),
      .o_c_ready    (col_ready),
      .i_c_addr     (col_addr),
      .i_c_tag      (col_tag),
      .o_c_rsp_valid(col_rsp_valid),
      .o_c_rsp_tag  (col_rsp_tag),
      .o_valid      (o_val_valid),
      .i_ready      (i_val_ready),
      .o_addr       (o_val_addr),
      .i_rsp_valid  (i_val_rsp_valid),
      .i_inj        (fid_flip[F_OWN]),
      .o_wr         (fid_wr[F_OWN]),
      .o_perr       (fid_perr[F_OWN]),
      .o_idle       (mux_idle)
  );

  // ------------------------------------------------------------ tile queue
  ri_wsd_tq #(
      .TPC  (TPC),
      .DEPTH(TQ_DEPTH)
  ) u_tq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_mask (tp_mask),
      .i_push_tiles(tp_tiles),
      .o_push_ready(tp_ready),
      .o_valid     (tq_valid),
      .o_tiles     (tq_tiles),
      .i_ready     (i_tile_ready && !halt_r),
      .o_dperr     (tq_dperr),
      .o_cperr     (tq_cperr),
      .i_inj_data  (fid_flip_data[F_TQ]),
      .i_inj_ctrl  (fid_flip_ctrl[F_TQ]),
      .o_count     (tq_count)
  );

  // ------------------------------------------------------------ scale-record queue
  // Records enter with the bundle that holds their group-end tile (tile decoder) and so
  // are queued at least the value stage's two cycles and the tile queue's one before that
  // tile is offered. A record whose control field (entry) fails its check is not offered,
  // nor any after it (the decoder halts, as for the tile queue's control field); one whose
  // data field fails is offered poisoned and reported (FIFO_DATA) when taken.
  ri_wsd_scq #(
      .DEPTH(SCQ_DEPTH)
  ) u_scq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(sc_push),
      .o_push_ready(sc_ready),
      .i_push_rec  (sc_rec),
      .o_valid     (scq_valid),
      .o_rec       (scq_rec),
      .i_ready     (i_wsc_ready && o_wsc_valid),
      .o_dperr     (scq_dperr),
      .o_cperr     (scq_cperr),
      .i_inj_data  (scq_flip_data),
      .i_inj_ctrl  (scq_flip_ctrl),
      .o_count     (scq_count)
  );

  logic scq_ctrl_err;
  logic scq_data_err;

  always_comb begin
    o_wsc        = scq_rec;
    o_wsc.poison = scq_rec.poison || scq_dperr;
  end
  assign o_wsc_valid  = scq_valid && !scq_cperr && !halt_r;
  assign scq_ctrl_err = scq_valid && scq_cperr;
  assign scq_data_err = o_wsc_valid && i_wsc_ready && scq_dperr;

  // ------------------------------------------------------------ tile delivery
  // Nothing is delivered after a failed check. An offered tile whose control field fails
  // its parity check is not delivered, nor any after it (the decoder halts); a tile
  // whose data field fails is delivered with every value poisoned.
  logic [TPC-1:0] tq_ok;
  logic           tq_ctrl_err;
  logic           tq_data_err;

  always_comb begin
    for (int k = 0; k < TPC; k++) begin
      tq_ok[k] = 1'b1;
      for (int i = 0; i <= k; i++) begin
        if (tq_valid[i] && tq_cperr[i]) begin
          tq_ok[k] = 1'b0;
        end
      end
      o_tile[k]        = tq_tiles[k];
      o_tile[k].poison = tq_tiles[k].poison | {TILE_ELEMS{tq_dperr[k]}};
    end
    o_tile_valid = halt_r ? '0 : (tq_valid & tq_ok);
    tq_ctrl_err  = |(tq_valid & tq_cperr);
    tq_data_err  = i_tile_ready && (|(o_tile_valid & tq_dperr));
  end

  // ------------------------------------------------------------ error injection
  // An armed INJ_FIFO injection whose ID names one of the decoder's storages flips the
  // stored parity of its next write (ri_fifo_inj): for the tile queue and the value
  // slots the field bit chooses the data or the control field; the other storages have
  // a control field only and take either value of the field bit.
  always_comb begin
    for (int i = 0; i < NFID; i++) begin
      fid_wr_data[i] = fid_wr[i];
      fid_wr_ctrl[i] = fid_wr[i];
      fid_flip[i]    = fid_flip_data[i] || fid_flip_ctrl[i];
    end
    // The tile queue is written by the first tile of a push; the value slots' data field
    // by a value word, their control field by a bundle.
    fid_wr_data[F_TQ]  = tp_mask[0] && tp_ready && !i_flush;
    fid_wr_ctrl[F_TQ]  = tp_mask[0] && tp_ready && !i_flush;
    fid_wr_data[F_VAL] = val_wr_data;
    fid_wr_ctrl[F_VAL] = val_wr_ctrl;
  end

  // Write strobes of the two-field storages come from their own ports.
  assign fid_wr[F_TQ]    = 1'b0;
  assign fid_wr[F_VAL]   = 1'b0;
  assign fid_perr[F_TQ]  = 1'b0;
  assign fid_perr[F_VAL] = 1'b0;

  ri_fifo_inj #(
      .N   (NFID),
      .BASE(FID_WSD_TQ)
  ) u_inj (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_csr      (i_csr),
      .i_wr_data  (fid_wr_data),
      .i_wr_ctrl  (fid_wr_ctrl),
      .o_flip_data(fid_flip_data),
      .o_flip_ctrl(fid_flip_ctrl),
      .o_inj_done (fid_inj_done)
  );

  // The scale-record queue (ID FID_WSD_SCQ, not contiguous with IDs 3..10): both fields
  // are written by each push. Its hook is only built while the package counts the ID.
  if (32'(FID_WSD_SCQ) < FIFO_IDS) begin : g_scq_inj
    ri_fifo_inj #(
        .N   (1),
        .BASE(FID_WSD_SCQ)
    ) u_scq_inj (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_csr      (i_csr),
        .i_wr_data  (sc_push && sc_ready && !i_flush),
        .i_wr_ctrl  (sc_push && sc_ready && !i_flush),
        .o_flip_data(scq_flip_data),
        .o_flip_ctrl(scq_flip_ctrl),
        .o_inj_done (scq_inj_done)
    );
  end else begin : g_scq_noinj
    assign scq_flip_data = 1'b0;
    assign scq_flip_ctrl = 1'b0;
    assign scq_inj_done  = 1'b0;
  end

  // The walker's cursor valid bits and epoch (IDs FID_WSD_CURV and FID_WSD_EPOCH, one
  // field each, so either value of the field bit reaches them).
  if (32'(FID_WSD_EPOCH) < FIFO_IDS && FID_WSD_EPOCH == FID_WSD_CURV + 1'b1) begin : g_st_inj
    ri_fifo_inj #(
        .N   (2),
        .BASE(FID_WSD_CURV)
    ) u_st_inj (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_csr      (i_csr),
        .i_wr_data  (st_wr),
        .i_wr_ctrl  (st_wr),
        .o_flip_data(st_flip_data),
        .o_flip_ctrl(st_flip_ctrl),
        .o_inj_done (st_inj_done)
    );
  end else begin : g_st_noinj
    assign st_flip_data = '0;
    assign st_flip_ctrl = '0;
    assign st_inj_done  = 1'b0;
  end
  assign st_flip    = st_flip_data | st_flip_ctrl;

  assign o_inj_done = fid_inj_done || scq_inj_done || st_inj_done;

  // ------------------------------------------------------------ first error and halt
  // One report per cycle, in this order: a parity error of the walker's control state
  // (cursor valid bits, epoch: CTRL_PAR, fatal; the decoder halts), a control-field
  // parity error (FIFO_CTRL; the decoder halts), a format check (FORMAT; halts), a
  // data-field parity error (FIFO_DATA; the data is poisoned and the stream continues).
  // A lower report in the same cycle is dropped; its data is poisoned all the same.
  // Nothing is reported once halted. The tile decoder works on earlier segments than the walker, so its format
  // report wins over the walker's.
  logic perr_ctrl;
  logic perr_data;

  assign first_err = tdec_err.valid ? tdec_err : walk_err;
  assign perr_ctrl = tq_ctrl_err || val_perr_ctrl || (fid_perr != '0) || scq_ctrl_err;
  assign perr_data = tq_data_err || val_perr_data || scq_data_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      halt_r      <= 1'b0;
      err_r.valid <= 1'b0;
    end else begin
      err_r.valid <= !halt_r && (st_perr || perr_ctrl || first_err.valid || perr_data);
      if (st_perr || perr_ctrl || first_err.valid) begin
        halt_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!halt_r && (st_perr || perr_ctrl || first_err.valid || perr_data)) begin
      err_r.src <= SRC_WSD;
      if (st_perr) begin
        err_r.cls  <= ERR_CTRL_PAR;
        err_r.addr <= '0;
        err_r.info <= '0;
      end else if (perr_ctrl) begin
        err_r.cls  <= ERR_FIFO_CTRL;
        err_r.addr <= '0;
        err_r.info <= '0;
      end else if (first_err.valid) begin
        err_r.cls  <= ERR_FORMAT;
        err_r.addr <= AXI_AW'(first_err.addr);
        err_r.info <= {first_err.brow, first_err.tpos, first_err.check};
      end else begin
        err_r.cls  <= ERR_FIFO_DATA;
        err_r.addr <= '0;
        err_r.info <= '0;
      end
    end
  end

  assign o_err = err_r;

  assign o_idle = walk_idle && meta_idle && tdec_idle && val_idle && mux_idle &&
      (tq_count == '0) && (scq_count == '0);

  // ------------------------------------------------------------ parameter checks
  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("ri_wsd_top: unsupported configuration");
  end
  if (SCQ_DEPTH < 2) begin : g_scq_check
    $error("ri_wsd_top: scale-record queue too shallow");
  end
  if (KS > 16 || (KS & (KS - 1)) != 0) begin : g_ks_check
    $error("ri_wsd_top: tile columns per K-slice must be a power of two up to 16");
  end

`ifndef SYNTHESIS
  a_tile_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((o_tile_valid & (o_tile_valid + 1'b1)) == '0))
  else $error("ri_wsd_top: tile bundle not prefix-valid");
  // A halting report is a single pulse; data-field reports (the stream continues) may
  // follow each other when every write is injected.
  a_err_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_err.valid && o_err.cls != ERR_FIFO_DATA) |=> !o_err.valid)
  else $error("ri_wsd_top: error reported twice");
  a_no_tile_after_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halt_r |-> o_tile_valid == '0)
  else $error("ri_wsd_top: tile delivered after a failed check");
  // Every delivered group-end tile has had its scale record pushed, in tile order (a
  // shadow list of the entries of the records pushed since the last flush).
  int unsigned sh_q[$];
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sh_q.delete();
    end else begin
      if (sc_push && sc_ready) begin
        sh_q.push_back(32'(sc_rec.entry));
      end
      if (i_tile_ready) begin
        for (int k = 0; k < TPC; k++) begin
          if (o_tile_valid[k] && o_tile[k].seg_last && o_tile[k].gend) begin
            a_sc_for_gend :
            assert (sh_q.size() != 0 && sh_q[0] == 32'(o_tile[k].entry))
            else $error("ri_wsd_top: group-end tile without its scale record");
            if (sh_q.size() != 0) begin
              void'(sh_q.pop_front());
            end
          end
        end
      end
    end
  end
  a_gend_on_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tile_valid[0] && o_tile[0].gend) |-> o_tile[0].seg_last)
  else $error("ri_wsd_top: gend on a tile that does not end its segment");
`endif

endmodule
