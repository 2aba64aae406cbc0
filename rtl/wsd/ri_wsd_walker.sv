// ri_wsd_walker: job intake, base-table load and cursor walk of the weight stream decoder.
// Base table (once per pass, when br_base or the weight image changes): every pointer of
// the pass is read as two 4-byte halves, checked (POISON, PTR_BOUND, PTR_ORDER, VAL_BYTES
// of an empty block row) and stored as {first tile, first value offset, end tile, end
// value offset}; then the first column index of every non-empty block row is read and
// checked (POISON, COL_RANGE). Working cursors {tile, value offset, next column} are
// written back by the tile decoder at the end of each segment. A per-entry valid bit,
// cleared at every pg_first job, selects the working or the base cursor, so the reset at
// a pixel group costs no cycle; write-backs carry the epoch of their segment and a stale
// one does not set the valid bit. Walk: one pass entry per cycle (RAM read, then select
// and test against i_layer.ks_cols tile columns); non-empty segments, the marker-only
// segment of a job whose last segment is empty and, in a gend job, a null segment for
// each entry without a tile go to the segment queue with their scale-record address
// (ri_wsd_sadr). An entry with a segment in flight (not yet written back) is not read
// until its write-back is done. Parity (control fields, FIFO_CTRL): segment queue and
// in-flight list (FIFO ID 5, one even-parity bit per entry, both written by a segment's
// push; the queue entry checked when popped, the in-flight entries whenever held),
// cursor tables (FIFO ID 10, one bit per base, first-column and working entry, checked
// when the walk or the load uses it). Handshakes: jobs and segments valid/ready; load
// reads valid/ready, responses in order SPM_RD_LAT cycles after acceptance.
module ri_wsd_walker
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_wsd_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NSUB = WB / SUB_BITS
) (
    input  logic                   i_clk,            // clock
    input  logic                   i_rst_n,          // synchronous reset, active low
    /* verilator lint_off UNUSEDSIGNAL */  // image bases and sizes only
    input  layer_t                 i_layer,          // layer of the running command
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_flush,          // drop jobs, segments and the base table
    input  logic                   i_halt,           // a format check failed: stop
    // weight jobs
    input  logic                   i_job_valid,      // job offered
    output logic                   o_job_ready,      // job taken
    input  wsd_job_t               i_job,            // job
    // base-table load reads (the walker owns the metadata port while o_ld_active)
    output logic                   o_ld_active,      // base-table load in progress
    output logic                   o_ld_req_valid,   // read offered
    input  logic                   i_ld_req_ready,   // read accepted
    output wsd_ld_tag_t            o_ld_req_tag,     // item address and kind
    input  logic                   i_ld_rsp_valid,   // read data returned
    input  wsd_ld_tag_t            i_ld_rsp_tag,     // tag of the returned read
    input  logic        [  WB-1:0] i_ld_rsp_data,    // word
    input  logic        [NSUB-1:0] i_ld_rsp_poison,  // poison per 64-bit sub-word
    // segments to the metadata fetcher
    output logic                   o_seg_valid,      // segment available
    input  logic                   i_seg_ready,      // segment taken
    output wsd_seg_t               o_seg,            // segment
    output logic                   o_seg_par,        // its stored parity bit
    // cursor write-back from the tile decoder
    input  logic                   i_wb_valid,       // a segment ended
    input  wsd_wb_t                i_wb,             // cursor after the segment
    // status
    output wsd_ferr_t              o_err,            // failed check (one cycle)
    // parity: flips of this cycle's writes, errors of used entries
    input  logic                   i_inj_seg,        // flip this segment push
    output logic                   o_wr_seg,         // a segment is pushed
    output logic                   o_perr_seg,       // segment entry failed
    input  logic                   i_inj_cur,        // flip this cursor-table write
    output logic                   o_wr_cur,         // a cursor-table write
    output logic                   o_perr_cur,       // cursor entry failed
    output logic                   o_idle            // no job, segment or load read pending
);

  localparam int unsigned NE = acc_entries(CFG);
  localparam int unsigned EW = acc_entry_w(CFG);
  localparam int unsigned WBY = CFG.WORD_BITS / 8;
  localparam int unsigned WBYW = $clog2(WBY);
  // Segment queue: four at Vision-inference, two at WSD_TPC <= 2 (Sensor-hub), where a
  // segment of up to four tiles takes at least two decoder cycles, so two queued
  // segments keep the metadata buffers behind the queue filled.
  localparam int unsigned SEGQ = (CFG.WSD_TPC > 2) ? 4 : 2;
  localparam int unsigned NIF = 8;  // segments in flight between walk and write-back
  localparam int unsigned IFW = $clog2(NIF);
  localparam int unsigned SQW = $clog2(SEGQ + 1);
  localparam int unsigned PCNT_W = ENT_W + 2;  // pointer halves counter

  typedef enum logic [2:0] {
    LS_IDLE  = 3'd0,  // no load
    LS_DRAIN = 3'd1,  // wait until every segment in flight is written back
    LS_PTR   = 3'd2,  // read and check the pointers
    LS_COL   = 3'd3   // read and check the first column index of each block row
  } ld_state_e;

  typedef struct packed {
    logic [TIDX_W-1:0] tile0;
    logic [VOFF_W-1:0] voff0;
    logic [TIDX_W-1:0] tile_end;
    logic [VOFF_W-1:0] voff_end;
  } base_ent_t;

  typedef struct packed {
    logic [TIDX_W-1:0] tile;
    logic [VOFF_W-1:0] voff;
    logic [COL_W-1:0]  ncol;
  } work_ent_t;

  // One cursor-table entry: base cursor, first column index and working cursor, each
  // with its even-parity bit.
  typedef struct packed {
    logic             bpar;
    base_ent_t        base;
    logic             cpar;
    logic [COL_W-1:0] col0;
    logic             wpar;
    work_ent_t        work;
  } cur_ent_t;

  // ------------------------------------------------------------ state
  logic job_vld_r;
  wsd_job_t job_r;
  logic [ENT_W:0] e_r;
  logic need_ld_r;
  logic epoch_r;
  logic [NE-1:0] ent_vld_r;
  logic base_ok_r;
  logic [15:0] base_br_r;
  logic [SPM_AW-1:0] sig_ptr_r;
  logic [19:0] sig_tiles_r;
  logic [19:0] sig_vbytes_r;
  logic [SPM_AW-1:0] col_base_r;  // column array base of the table being loaded
  ld_state_e ld_st_r;
  logic [PCNT_W-1:0] pi_r;  // pointer halves issued
  logic [PCNT_W-1:0] pr_r;  // pointer halves returned
  logic [31:0] ptile_r;  // tile half of the pointer being assembled
  logic ptpois_r;
  logic [31:0] prev_tile_r;  // previous complete pointer
  logic [31:0] prev_voff_r;
  logic [ENT_W:0] c_rd_e_r;  // next entry read in the column phase
  logic c_out_vld_r;  // entry c_out_e_r waits for its column read
  logic [ENT_W:0] c_out_e_r;
  logic c_hold_r;  // the table output holds entry c_out_e_r
  logic creq_vld_r;  // first-column read of an entry, offered
  logic [ENT_W:0] creq_e_r;
  logic [SPM_AW-1:0] creq_addr_r;
  logic cw_vld_r;  // first column returned: re-read its entry
  logic [EW-1:0] cw_e_r;
  logic [COL_W-1:0] cw_col_r;
  logic cw_flip_r;
  logic cr_vld_r;  // re-read entry at the table output: write it
  logic [EW-1:0] cr_e_r;
  logic [COL_W-1:0] cr_col_r;
  logic cr_flip_r;
  logic [4:0] ld_out_r;  // load reads outstanding
  logic ld_pend_r;  // load read offered and not yet accepted
  logic w2_vld_r;
  logic [ENT_W-1:0] w2_e_r;
  logic w2_work_r;
  logic w2_last_r;
  logic w2_none_r;
  logic w2_epoch_r;
  /* verilator lint_off UNUSEDSIGNAL */  // the job fields a segment carries
  wsd_job_t w2_job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENT_W-1:0] if_ent_r[NIF];
  logic [NIF-1:0] if_par_r;  // even parity of each in-flight entry
  logic [NIF-1:0] if_vld_r;
  logic [IFW-1:0] if_head_r;
  logic [IFW-1:0] if_tail_r;
  logic [IFW:0] if_cnt_r;
  // Scale-record addresses (gend jobs).
  logic job_first_r;  // no walk cycle of the job yet
  logic w2_first_r;  // the entry in W2 is the first of its job
  logic [SPM_AW-1:0] sc_cur;  // scale-record address of the entry in W2

  // ------------------------------------------------------------ combinational signals
  logic job_acc;
  logic need_ld;
  logic pg_clear;
  logic no_ent;
  logic haz;
  logic space_ok;
  logic w1_fire;
  logic w1_last;
  logic drained;
  logic [PCNT_W-1:0] ptr_halves;
  logic ptr_req;
  logic col_req;
  logic ld_fire;
  logic c_next;  // the column phase moves to its next entry
  logic c_take;  // the waiting entry is done (request registered or none)
  logic c_nonempty;  // the waiting entry's block row has a tile
  logic c_read;  // the column phase reads the table
  logic ptr_done;
  logic col_done;
  cur_ent_t cur_rd;
  base_ent_t base_rd;
  logic [COL_W-1:0] col0_rd;
  work_ent_t work_rd;
  logic cur_we;
  logic [EW-1:0] cur_waddr;
  cur_ent_t cur_wdata;
  work_ent_t cur;
  logic [16:0] kc_end;
  logic nonempty;
  logic below;
  logic seg_push;
  logic null_push;
  wsd_seg_t seg_nxt;
  logic segq_push_ready;
  logic [SQW-1:0] segq_count;
  /* verilator lint_off UNUSEDSIGNAL */  // parity is checked here, not by the FIFO
  logic segq_par;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$bits(wsd_seg_t):0] segq_out;  // {parity, segment}
  logic flip_base;
  logic flip_col0;
  logic flip_work;
  logic base_par;  // stored parity bits of the entry read
  logic col0_par;
  logic work_par;
  logic [31:0] rsp_dword;
  logic [COL_W-1:0] rsp_col;
  logic rsp_pois;
  logic rsp_ptr_v;
  logic rsp_col_v;
  wsd_ferr_t err_ptr;
  wsd_ferr_t err_col;
  wsd_ferr_t err_w2;
  logic base_we;
  logic [EW-1:0] base_waddr;
  base_ent_t base_wdata;
  logic col0_we;
  logic ram_re;
  logic [EW-1:0] ram_raddr;

  // ------------------------------------------------------------ job intake
  assign no_ent = (job_r.br_lo > job_r.br_hi);
  assign w1_last = no_ent || (e_r[ENT_W-1:0] == job_r.br_hi);
  assign o_job_ready = !i_halt && (!job_vld_r || (w1_fire && w1_last));
  assign job_acc = i_job_valid && o_job_ready;
  assign need_ld = !base_ok_r || i_job.cmd_first || (i_job.br_base != base_br_r) ||
      (i_layer.wt_ptr_base != sig_ptr_r) || (i_layer.wt_tiles != sig_tiles_r) ||
      (i_layer.wt_val_bytes != sig_vbytes_r);
  // A new pixel group (or a new base table) invalidates every working cursor.
  assign pg_clear = job_acc && (i_job.pg_first || need_ld);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      job_vld_r <= 1'b0;
      need_ld_r <= 1'b0;
      e_r       <= '0;
    end else begin
      if (job_acc) begin
        job_vld_r <= 1'b1;
        need_ld_r <= need_ld;
        e_r       <= {1'b0, i_job.br_lo};
      end else if (w1_fire && w1_last) begin
        job_vld_r <= 1'b0;
      end else if (w1_fire) begin
        e_r <= e_r + 1'b1;
      end
      if (ld_st_r == LS_COL && col_done) begin
        need_ld_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_acc) begin
      job_r <= i_job;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      job_first_r <= 1'b0;
    end else if (job_acc) begin
      job_first_r <= 1'b1;
    end else if (w1_fire) begin
      job_first_r <= 1'b0;
    end
  end

  // ------------------------------------------------------------ scale-record addresses
  ri_wsd_sadr u_sadr (
      .i_clk      (i_clk),
      .i_layer    (i_layer),
      .i_job      (job_r),
      .i_pass_br  (base_br_r),
      .i_job_first(job_first_r),
      .i_w1_fire  (w1_fire),
      .i_w2_valid (w2_vld_r),
      .i_w2_first (w2_first_r),
      .o_addr     (sc_cur)
  );

  // ------------------------------------------------------------ cursor valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r   <= 1'b0;
      ent_vld_r <= '0;
    end else if (i_flush) begin
      ent_vld_r <= '0;
    end else if (pg_clear) begin
      epoch_r   <= !epoch_r;
      ent_vld_r <= '0;
    end else if (i_wb_valid && (i_wb.epoch == epoch_r)) begin
      ent_vld_r[i_wb.entry[EW-1:0]] <= 1'b1;
    end
  end

  // ------------------------------------------------------------ base-table load FSM
  assign drained = (if_cnt_r == '0) && !w2_vld_r;
  assign ptr_halves = PCNT_W'({job_r.br_cnt, 1'b0}) + PCNT_W'(2);
  assign ptr_done = (pi_r == ptr_halves) && (pr_r == ptr_halves);
  assign col_done   = (c_rd_e_r == {1'b0, job_r.br_cnt}) && !c_out_vld_r && (ld_out_r == '0) &&
      !cw_vld_r && !cr_vld_r && !creq_vld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ld_st_r   <= LS_IDLE;
      base_ok_r <= 1'b0;
    end else begin
      case (ld_st_r)
        LS_IDLE: begin
          if (job_vld_r && need_ld_r && !i_halt) begin
            ld_st_r <= LS_DRAIN;
          end
        end
        LS_DRAIN: begin
          if (drained) begin
            ld_st_r   <= LS_PTR;
            base_ok_r <= 1'b0;
          end
        end
        LS_PTR: begin
          if (ptr_done) begin
            ld_st_r <= LS_COL;
          end
        end
        LS_COL: begin
          if (col_done) begin
            ld_st_r   <= LS_IDLE;
            base_ok_r <= 1'b1;
          end
        end
        default: ld_st_r <= LS_IDLE;
      endcase
    end
  end

  // Image signature and pass of the table, taken when the load starts. The load's read
  // addresses come from these registers, not from i_layer, so no unit input reaches the
  // metadata port's address combinationally.
  always_ff @(posedge i_clk) begin
    if (ld_st_r == LS_DRAIN && drained) begin
      base_br_r    <= job_r.br_base;
      sig_ptr_r    <= i_layer.wt_ptr_base;
      sig_tiles_r  <= i_layer.wt_tiles;
      sig_vbytes_r <= i_layer.wt_val_bytes;
      col_base_r   <= i_layer.wt_col_base;
    end
  end

  // ------------------------------------------------------------ load read requests
  assign ptr_req        = (ld_st_r == LS_PTR) && (pi_r != ptr_halves);
  assign col_req        = (ld_st_r == LS_COL) && creq_vld_r;
  // The port passes to the load only after the drain, so the segments in flight finish.
  assign o_ld_active    = (ld_st_r == LS_PTR) || (ld_st_r == LS_COL);
  // After a failed check no new read starts; a read already offered stays offered.
  assign o_ld_req_valid = (!i_halt || ld_pend_r) && (ptr_req || col_req);
  assign ld_fire        = o_ld_req_valid && i_ld_req_ready;

  always_comb begin
    o_ld_req_tag = '0;
    if (ld_st_r == LS_PTR) begin
      o_ld_req_tag.kind  = pi_r[0] ? LD_PTR_VOFF : LD_PTR_TILE;
      o_ld_req_tag.index = pi_r[ENT_W+1:1];
      o_ld_req_tag.addr  = sig_ptr_r + SPM_AW'({base_br_r, 3'b000}) + SPM_AW'({pi_r, 2'b00});
    end else begin
      o_ld_req_tag.kind  = LD_COL0;
      o_ld_req_tag.index = creq_e_r;
      o_ld_req_tag.addr  = creq_addr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pi_r     <= '0;
      pr_r     <= '0;
      ld_out_r <= '0;
    end else begin
      if (ld_st_r == LS_DRAIN) begin
        pi_r <= '0;
        pr_r <= '0;
      end else begin
        if (ld_fire && ptr_req) begin
          pi_r <= pi_r + 1'b1;
        end
        if (rsp_ptr_v) begin
          pr_r <= pr_r + 1'b1;
        end
      end
      ld_out_r <= ld_out_r + 5'(ld_fire) - 5'(i_ld_rsp_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ld_pend_r <= 1'b0;
    end else begin
      ld_pend_r <= o_ld_req_valid && !i_ld_req_ready;
    end
  end

  // Column phase: read the entry, then register the request for its first column index
  // (the request register holds it until accepted). The table has one write port and
  // whole-entry writes, so a returned first column is written with the entry's base
  // fields: the entry is re-read (cw stage, taking the read port that cycle) and written
  // the cycle after (cr stage). An entry whose output was displaced by a re-read before
  // its request was registered is read again.
  assign c_nonempty = (base_rd.tile0 < base_rd.tile_end);
  assign c_take = (ld_st_r == LS_COL) && !i_halt && c_out_vld_r && c_hold_r &&
      (!c_nonempty || !creq_vld_r || (ld_fire && col_req));
  assign c_next = (ld_st_r == LS_COL) && !i_halt && (!c_out_vld_r || c_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || ld_st_r != LS_COL) begin
      creq_vld_r <= 1'b0;
    end else if (c_take && c_nonempty) begin
      creq_vld_r <= 1'b1;
    end else if (ld_fire && col_req) begin
      creq_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_take && c_nonempty) begin
      creq_e_r    <= c_out_e_r;
      creq_addr_r <= col_base_r + SPM_AW'({base_rd.tile0, 1'b0});
    end
  end
  assign c_read = (ld_st_r == LS_COL) && !cw_vld_r &&
      ((c_next && c_rd_e_r != {1'b0, job_r.br_cnt}) || (c_out_vld_r && !c_hold_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || ld_st_r != LS_COL) begin
      c_rd_e_r    <= '0;
      c_out_vld_r <= 1'b0;
      c_out_e_r   <= '0;
      c_hold_r    <= 1'b0;
    end else begin
      if (c_next) begin
        c_out_vld_r <= (c_rd_e_r != {1'b0, job_r.br_cnt});
        c_out_e_r   <= c_rd_e_r;
        if (c_rd_e_r != {1'b0, job_r.br_cnt}) begin
          c_rd_e_r <= c_rd_e_r + 1'b1;
        end
      end
      // The output holds the waiting entry after its own read, until another read.
      if (cw_vld_r) begin
        c_hold_r <= 1'b0;
      end else if (c_read) begin
        c_hold_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cw_vld_r <= 1'b0;
      cr_vld_r <= 1'b0;
    end else begin
      cw_vld_r <= col0_we;
      cr_vld_r <= cw_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (col0_we) begin
      cw_e_r    <= i_ld_rsp_tag.index[EW-1:0];
      cw_col_r  <= rsp_col;
      cw_flip_r <= flip_col0;
    end
    if (cw_vld_r) begin
      cr_e_r    <= cw_e_r;
      cr_col_r  <= cw_col_r;
      cr_flip_r <= cw_flip_r;
    end
  end

  // ------------------------------------------------------------ load responses
  always_comb begin
    rsp_dword = i_ld_rsp_data[32*i_ld_rsp_tag.addr[WBYW-1:2]+:32];
    rsp_col   = i_ld_rsp_data[16*i_ld_rsp_tag.addr[WBYW-1:1]+:16];
    rsp_pois  = i_ld_rsp_poison[0];
    for (int s = 0; s < NSUB; s++) begin
      if (32'(i_ld_rsp_tag.addr[WBYW-1:0] >> 3) == s) begin
        rsp_pois = i_ld_rsp_poison[s];
      end
    end
  end

  assign rsp_ptr_v = i_ld_rsp_valid && (i_ld_rsp_tag.kind != LD_COL0);
  assign rsp_col_v = i_ld_rsp_valid && (i_ld_rsp_tag.kind == LD_COL0);

  always_ff @(posedge i_clk) begin
    if (rsp_ptr_v && i_ld_rsp_tag.kind == LD_PTR_TILE) begin
      ptile_r  <= rsp_dword;
      ptpois_r <= rsp_pois;
    end
    if (rsp_ptr_v && i_ld_rsp_tag.kind == LD_PTR_VOFF) begin
      prev_tile_r <= ptile_r;
      prev_voff_r <= rsp_dword;
    end
  end

  // Pointer checks when its second half arrives; entry b-1 is complete with pointer b.
  always_comb begin
    logic [15:0] brow;
    logic        pois;
    logic        first;
    err_ptr      = '0;
    brow         = base_br_r + 16'(i_ld_rsp_tag.index);
    pois         = ptpois_r || rsp_pois;
    first        = (i_ld_rsp_tag.index == '0);
    err_ptr.addr = i_ld_rsp_tag.addr - SPM_AW'(4);
    err_ptr.brow = brow;
    if (rsp_ptr_v && i_ld_rsp_tag.kind == LD_PTR_VOFF) begin
      if (pois) begin
        err_ptr.valid = 1'b1;
        err_ptr.check = FMT_POISON;
      end else if ((ptile_r > 32'(i_layer.wt_tiles)) ||
                   (rsp_dword > 32'(i_layer.wt_val_bytes))) begin
        err_ptr.valid = 1'b1;
        err_ptr.check = FMT_PTR_BOUND;
      end else if (!first && ((ptile_r < prev_tile_r) || (rsp_dword < prev_voff_r))) begin
        err_ptr.valid = 1'b1;
        err_ptr.check = FMT_PTR_ORDER;
      end else if (!first && (ptile_r == prev_tile_r) && (rsp_dword != prev_voff_r)) begin
        err_ptr.valid = 1'b1;
        err_ptr.check = FMT_VAL_BYTES;
        err_ptr.brow  = brow - 16'd1;
      end
    end
  end

  assign base_we = rsp_ptr_v && (i_ld_rsp_tag.kind == LD_PTR_VOFF) &&
      (i_ld_rsp_tag.index != '0) && !err_ptr.valid;
  assign base_waddr = EW'(i_ld_rsp_tag.index - 1'b1);
  assign base_wdata = '{
          tile0: prev_tile_r[TIDX_W-1:0],
          voff0: prev_voff_r[VOFF_W-1:0],
          tile_end: ptile_r[TIDX_W-1:0],
          voff_end: rsp_dword[VOFF_W-1:0]
      };

  // First column index checks.
  always_comb begin
    err_col      = '0;
    err_col.addr = i_ld_rsp_tag.addr;
    err_col.brow = base_br_r + 16'(i_ld_rsp_tag.index);
    if (rsp_col_v) begin
      if (rsp_pois) begin
        err_col.valid = 1'b1;
        err_col.check = FMT_POISON;
      end else if (rsp_col >= i_layer.kc_total) begin
        err_col.valid = 1'b1;
        err_col.check = FMT_COL_RANGE;
      end
    end
  end

  assign col0_we = rsp_col_v && !err_col.valid;

  // ------------------------------------------------------------ cursor table
  // Reads: the walk (entry e), the column phase (its entry, or an entry to re-read).
  assign ram_re  = w1_fire || c_read || cw_vld_r;
  always_comb begin
    ram_raddr = e_r[EW-1:0];
    if (ld_st_r == LS_COL) begin
      ram_raddr = (c_out_vld_r && !c_hold_r) ? c_out_e_r[EW-1:0] : c_rd_e_r[EW-1:0];
    end
    // A re-read of the column phase takes the port first.
    if (cw_vld_r) begin
      ram_raddr = cw_e_r;
    end
  end

  // Writes, never two in a cycle: a pointer of the load (base fields; the first column
  // and the working cursor are not valid yet and written zero with even parity), a first
  // column (with the re-read base fields and their stored parity bit), a write-back
  // (with the base fields and parity bits its segment read). A single-shot injection
  // flips the parity bit of the field the write brings in.
  assign o_wr_cur  = cur_we;
  assign flip_base = i_inj_cur && base_we;
  assign flip_col0 = i_inj_cur && col0_we;
  assign flip_work = i_inj_cur && i_wb_valid;
  assign cur_we    = base_we || cr_vld_r || i_wb_valid;

  always_comb begin
    cur_wdata = '0;
    cur_waddr = i_wb.entry[EW-1:0];
    if (base_we) begin
      cur_waddr      = base_waddr;
      cur_wdata.base = base_wdata;
      cur_wdata.bpar = (^base_wdata) ^ flip_base;
    end else if (cr_vld_r) begin
      cur_waddr      = cr_e_r;
      cur_wdata.base = base_rd;
      cur_wdata.bpar = base_par;
      cur_wdata.col0 = cr_col_r;
      cur_wdata.cpar = (^cr_col_r) ^ cr_flip_r;
    end else begin
      cur_wdata.base = '{
          tile0: i_wb.tile_row0,
          voff0: i_wb.voff_row0,
          tile_end: i_wb.tile_end,
          voff_end: i_wb.voff_end
      };
      cur_wdata.bpar = i_wb.bpar;
      cur_wdata.col0 = i_wb.col_row0;
      cur_wdata.cpar = i_wb.cpar;
      cur_wdata.work = '{tile: i_wb.tile, voff: i_wb.voff, ncol: i_wb.ncol};
      cur_wdata.wpar = (^{i_wb.tile, i_wb.voff, i_wb.ncol}) ^ flip_work;
    end
  end

  ri_ram_1r1w #(
      .WIDTH($bits(cur_ent_t)),
      .DEPTH(NE)
  ) u_cur_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(cur_rd),
      .i_we   (cur_we),
      .i_waddr(cur_waddr),
      .i_wdata(cur_wdata)
  );

  assign base_rd  = cur_rd.base;
  assign base_par = cur_rd.bpar;
  assign col0_rd  = cur_rd.col0;
  assign col0_par = cur_rd.cpar;
  assign work_rd  = cur_rd.work;
  assign work_par = cur_rd.wpar;

  // Cursor entries are checked where they are used: the base entry by the walk (every
  // entry it tests) and by the column phase of the load (its first-tile address), the
  // working or the first-column entry when the walk selects it (a first column exists
  // only for a non-empty block row).
  always_comb begin
    o_perr_cur = 1'b0;
    if (w2_vld_r && !w2_none_r) begin
      if ((^base_rd) != base_par) begin
        o_perr_cur = 1'b1;
      end
      if (w2_work_r && ((^work_rd) != work_par)) begin
        o_perr_cur = 1'b1;
      end
      if (!w2_work_r && (base_rd.tile0 < base_rd.tile_end) && ((^col0_rd) != col0_par)) begin
        o_perr_cur = 1'b1;
      end
    end
    if (c_take && c_nonempty && ((^base_rd) != base_par)) begin
      o_perr_cur = 1'b1;
    end
  end

  // ------------------------------------------------------------ walk, stage 1 (read)
  always_comb begin
    haz = w2_vld_r && (w2_e_r == e_r[ENT_W-1:0]);
    for (int i = 0; i < NIF; i++) begin
      if (if_vld_r[i] && (if_ent_r[i] == e_r[ENT_W-1:0])) begin
        haz = 1'b1;
      end
    end
    if (no_ent) begin
      haz = 1'b0;
    end
  end

  assign space_ok = (32'(segq_count) + 32'(w2_vld_r) < SEGQ) &&
      (32'(if_cnt_r) + 32'(w2_vld_r) < NIF);
  assign w1_fire = job_vld_r && !need_ld_r && (ld_st_r == LS_IDLE) && !i_halt && !haz && space_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      w2_vld_r <= 1'b0;
    end else begin
      w2_vld_r <= w1_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w1_fire) begin
      w2_e_r     <= e_r[ENT_W-1:0];
      w2_work_r  <= ent_vld_r[e_r[EW-1:0]];
      w2_last_r  <= w1_last;
      w2_none_r  <= no_ent;
      w2_epoch_r <= epoch_r;
      w2_job_r   <= job_r;
      w2_first_r <= job_first_r;
    end
  end

  // ------------------------------------------------------------ walk, stage 2 (test)
  assign cur = w2_work_r ? work_rd : '{tile: base_rd.tile0, voff: base_rd.voff0, ncol: col0_rd};
  // The K-slice is the layer's ks_cols tile columns (dataflow chapter, Loop nest).
  assign kc_end = {1'b0, w2_job_r.kc0} + 17'(i_layer.ks_cols);
  assign nonempty = !w2_none_r && (cur.tile < base_rd.tile_end) && ({1'b0, cur.ncol} < kc_end);
  // A next tile before the K-slice was skipped by an earlier job: the image does not
  // follow the layout the loop nest streams (depthwise tile off the block diagonal).
  assign below = nonempty && (cur.ncol < w2_job_r.kc0);
  assign seg_push = w2_vld_r && nonempty && !below;
  // A gend job closes the group of every entry of its range: an entry without a tile in
  // the K-slice gets a null segment; otherwise only the job's last entry does.
  assign null_push = w2_vld_r && !nonempty && (w2_last_r || w2_job_r.gend);

  always_comb begin
    err_w2       = '0;
    err_w2.valid = w2_vld_r && below;
    err_w2.check = FMT_COL_ORDER;
    err_w2.brow  = w2_job_r.br_base + 16'(w2_e_r);
    err_w2.tpos  = TPOS_W'(cur.tile - base_rd.tile0);
    err_w2.addr  = i_layer.wt_col_base + SPM_AW'({cur.tile, 1'b0});
  end

  always_comb begin
    seg_nxt           = '0;
    seg_nxt.null_seg  = !nonempty;
    seg_nxt.gend      = w2_job_r.gend;
    seg_nxt.saddr     = sc_cur;
    seg_nxt.entry     = w2_e_r;
    seg_nxt.brow      = w2_job_r.br_base + 16'(w2_e_r);
    seg_nxt.tile      = cur.tile;
    seg_nxt.tile_row0 = base_rd.tile0;
    seg_nxt.tile_end  = base_rd.tile_end;
    seg_nxt.voff      = cur.voff;
    seg_nxt.voff_end  = base_rd.voff_end;
    seg_nxt.voff_row0 = base_rd.voff0;
    seg_nxt.col_row0  = col0_rd;
    seg_nxt.bpar      = base_par;
    seg_nxt.cpar      = col0_par;
    seg_nxt.ncol      = cur.ncol;
    seg_nxt.kc0       = w2_job_r.kc0;
    seg_nxt.job_last  = w2_last_r;
    seg_nxt.pg_last   = w2_job_r.pg_last;
    seg_nxt.buf_id    = w2_job_r.buf_id;
    seg_nxt.bank      = w2_job_r.bank;
    seg_nxt.epoch     = w2_epoch_r;
  end

  // Segment queue entries carry an even-parity bit, checked when the entry is popped;
  // the bit goes on with the segment into its metadata buffer's descriptor parity.
  assign o_wr_seg = seg_push || null_push;

  ri_fifo #(
      .WIDTH($bits(wsd_seg_t) + 1),
      .DEPTH(SEGQ)
  ) u_segq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(seg_push || null_push),
      .o_push_ready(segq_push_ready),
      .i_push_data ({(^seg_nxt) ^ i_inj_seg, seg_nxt}),
      .o_pop_valid (o_seg_valid),
      .i_pop_ready (i_seg_ready),
      .o_pop_data  (segq_out),
      .o_count     (segq_count),
      .o_parity_err(segq_par)
  );

  assign o_seg     = segq_out[$bits(wsd_seg_t)-1:0];
  assign o_seg_par = segq_out[$bits(wsd_seg_t)];

  // In-flight entries are compared with the walk's entry every cycle, so each held one
  // is checked every cycle.
  always_comb begin
    o_perr_seg = o_seg_valid && i_seg_ready && (^segq_out);
    for (int i = 0; i < NIF; i++) begin
      if (if_vld_r[i] && ((^if_ent_r[i]) != if_par_r[i])) begin
        o_perr_seg = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------ segments in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      if_vld_r  <= '0;
      if_head_r <= '0;
      if_tail_r <= '0;
      if_cnt_r  <= '0;
    end else begin
      if (seg_push) begin
        if_vld_r[if_tail_r] <= 1'b1;
        if_tail_r           <= if_tail_r + 1'b1;
      end
      if (i_wb_valid) begin
        if_vld_r[if_head_r] <= 1'b0;
        if_head_r           <= if_head_r + 1'b1;
      end
      if_cnt_r <= if_cnt_r + (IFW + 1)'(seg_push) - (IFW + 1)'(i_wb_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (seg_push) begin
      if_ent_r[if_tail_r] <= w2_e_r;
      if_par_r[if_tail_r] <= (^w2_e_r) ^ i_inj_seg;
    end
  end

  // ------------------------------------------------------------ status
  always_comb begin
    o_err = err_w2;
    if (err_ptr.valid) begin
      o_err = err_ptr;
    end else if (err_col.valid) begin
      o_err = err_col;
    end
  end

  assign o_idle = !job_vld_r && !w2_vld_r && (ld_st_r == LS_IDLE) && (if_cnt_r == '0) &&
      !o_seg_valid && (ld_out_r == '0);

  // ------------------------------------------------------------ parameter checks
  if (NE > 256) begin : g_ne_check
    $error("ri_wsd_walker: more pass entries than tile_t.entry can address");
  end

`ifndef SYNTHESIS
  a_segq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (seg_push || null_push) |->
      segq_push_ready)
  else $error("ri_wsd_walker: segment queue overflow");
  a_if_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_push |-> 32'(if_cnt_r) < NIF)
  else $error("ri_wsd_walker: in-flight list overflow");
  a_wb_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_valid |->
      (if_cnt_r != '0 && if_ent_r[if_head_r] == i_wb.entry))
  else $error("ri_wsd_walker: write-back of a segment not in flight");
  a_entry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (w1_fire && !no_ent) |-> 32'(e_r) < NE)
  else $error("ri_wsd_walker: pass entry beyond the cursor tables");
  a_no_walk_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w1_fire |-> !o_ld_active)
  else $error("ri_wsd_walker: walk during a base-table load");
  a_ks_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w1_fire |-> (i_layer.ks_cols != '0 && 32'(i_layer.ks_cols) <= kslice_cols(
      CFG
  )))
  else $error("ri_wsd_walker: K-slice width outside 1 .. WIN_CH/4");
  a_ld_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_ld_req_valid && !i_ld_req_ready) |=> o_ld_req_valid)
  else $error("ri_wsd_walker: load request withdrawn");
`endif

endmodule
