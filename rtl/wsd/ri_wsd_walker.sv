// ri_wsd_walker: job intake, cursor tables and cursor walk of the weight stream decoder.
// The base table (ri_wsd_bload, once per pass, when br_base or the weight image changes)
// holds each entry's base cursor {first tile, first value offset, end tile, end value
// offset} and first column index. Working cursors {tile, value offset, next column} are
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
// cursor tables (FIFO ID 10, one bit per base, first-column and working field, checked
// when the walk or the load uses it), cursor valid bits and epoch (IDs 34 and 35, one
// bit each, checked every cycle, fatal). Handshakes: jobs and segments valid/ready.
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
    // next command (preload of its first pass's base table)
    input  logic                   i_pre_valid,      // the next command follows this one
    /* verilator lint_off UNUSEDSIGNAL */  // image bases and sizes only
    input  layer_t                 i_pre_layer,      // its layer
    /* verilator lint_on UNUSEDSIGNAL */
    // weight jobs
    input  logic                   i_job_valid,      // job offered
    output logic                   o_job_ready,      // job taken
    input  wsd_job_t               i_job,            // job
    // base-table load reads (metadata port, after the segments' header reads)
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
    input  logic                   i_inj_curv,       // flip this valid-bit write
    output logic                   o_wr_curv,        // the valid bits are written
    input  logic                   i_inj_epoch,      // flip this epoch write
    output logic                   o_wr_epoch,       // the epoch is written
    output logic                   o_perr_state,     // valid bits or epoch failed (fatal)
    output logic                   o_idle            // no job, segment or load read pending
);

  localparam int unsigned NE = acc_entries(CFG);
  localparam int unsigned EW = acc_entry_w(CFG);
  // Segment queue: four at Vision-inference, two at WSD_TPC <= 2 (Sensor-hub), where a
  // segment of up to four tiles takes at least two decoder cycles, so two queued
  // segments keep the metadata buffers behind the queue filled.
  localparam int unsigned SEGQ = (CFG.WSD_TPC > 2) ? 4 : 2;
  localparam int unsigned NIF = 8;  // segments in flight between walk and write-back
  localparam int unsigned IFW = $clog2(NIF);
  localparam int unsigned SQW = $clog2(SEGQ + 1);

  // Cursor-table entries, each field with its even-parity bit: the base table (base
  // cursor), the first-column table (both written by the load only, two halves of
  // acc_entries each: the walk reads the current half, a load writes the other) and the
  // working-cursor table (written by the write-backs only), three RAM wrappers read
  // together at one entry.
  typedef struct packed {
    logic      bpar;
    wsd_base_t base;
  } base_ent_t;

  typedef struct packed {
    logic             cpar;
    logic [COL_W-1:0] col0;
  } col_ent_t;

  typedef struct packed {
    logic      wpar;
    wsd_work_t work;
  } work_ent_t;

  // ------------------------------------------------------------ state
  logic                           job_vld_r;
  wsd_job_t                       job_r;
  logic      [           ENT_W:0] e_r;
  logic                           need_ld_r;
  logic                           epoch_r;
  logic                           epoch_par_r;  // parity of the epoch: equal to it
  logic      [            NE-1:0] ent_vld_r;
  logic                           vld_par_r;  // even parity over the valid bits
  logic                           w2_vld_r;
  logic      [         ENT_W-1:0] w2_e_r;
  logic                           w2_work_r;
  logic                           w2_last_r;
  logic                           w2_none_r;
  logic                           w2_epoch_r;
  /* verilator lint_off UNUSEDSIGNAL */  // the job fields a segment carries
  wsd_job_t                       w2_job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [         ENT_W-1:0] if_ent_r                                               [NIF];
  logic      [           NIF-1:0] if_par_r;  // even parity of each in-flight entry
  logic      [           NIF-1:0] if_vld_r;
  logic      [           IFW-1:0] if_head_r;
  logic      [           IFW-1:0] if_tail_r;
  logic      [             IFW:0] if_cnt_r;
  // Scale-record addresses (gend jobs).
  logic                           job_first_r;  // no walk cycle of the job yet
  logic                           w2_first_r;  // the entry in W2 is the first of its job
  logic      [        SPM_AW-1:0] sc_cur;  // scale-record address of the entry in W2


  // ------------------------------------------------------------ combinational signals
  logic                           job_acc;
  logic                           vld_set;
  logic                           need_ld;
  logic                           pg_clear;
  logic                           no_ent;
  logic                           haz;
  logic                           space_ok;
  logic                           w1_fire;
  logic                           w1_last;
  base_ent_t                      bt_rd;
  col_ent_t                       ct_rd;
  col_ent_t                       ct_wdata;
  work_ent_t                      wt_rd;
  wsd_base_t                      base_rd;
  logic      [         COL_W-1:0] col0_rd;
  wsd_work_t                      work_rd;
  base_ent_t                      bt_wdata;
  work_ent_t                      wt_wdata;
  wsd_work_t                      cur;
  logic      [              16:0] kc_end;
  logic                           nonempty;
  logic                           below;
  logic                           seg_push;
  logic                           null_push;
  wsd_seg_t                       seg_nxt;
  logic                           segq_push_ready;
  logic      [           SQW-1:0] segq_count;
  /* verilator lint_off UNUSEDSIGNAL */  // parity is checked here, not by the FIFO
  logic                           segq_par;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [$bits(wsd_seg_t):0] segq_out;  // {parity, segment}
  logic                           flip_work;
  logic                           base_par;  // stored parity bits of the entry read
  logic                           col0_par;
  logic                           work_par;
  wsd_ferr_t                      err_w2;
  logic                           ram_re;
  logic      [            EW-1:0] ram_raddr;
  // base tables: the current half (walked) and the spare half (loaded)
  logic                           cur_half_r;
  logic                           cur_ok_r;
  wsd_tsig_t                      cur_sig_r;
  logic                           sp_ok_r;  // the spare half holds a complete table
  wsd_tsig_t                      sp_sig_r;
  logic                           pre_v_r;  // next command announced
  layer_t                         pre_layer_r;
  logic                           pre_tried_r;  // its preload ran (or runs)
  logic      [               7:0] pre_cnt;
  logic      [               7:0] pe;
  logic                           cur_same;
  logic                           sp_hit;
  logic                           swap;
  logic                           ld_start;
  logic      [               1:0] sw_wait_r;  // cycles after a swap before the walk
  logic                           pre_start;
  logic                           ld_cancel;
  // base-table load
  logic                           ld_busy;
  logic                           ld_pre;
  logic                           ld_done;
  logic                           ld_ok;
  wsd_tsig_t                      ld_sig;
  logic                           ld_bwe;
  logic      [              EW:0] ld_bwaddr;
  wsd_base_t                      ld_bwbase;
  logic                           ld_bwpar;
  logic                           ld_cwe;
  logic      [              EW:0] ld_cwaddr;
  logic      [         COL_W-1:0] ld_cwcol;
  logic                           ld_cwpar;
  wsd_ferr_t                      ld_err;
  logic                           ld_perr;
  logic                           ld_wr;
  logic                           ld_idle;

  // ------------------------------------------------------------ job intake
  assign no_ent      = (job_r.br_lo > job_r.br_hi);
  assign w1_last     = no_ent || (e_r[ENT_W-1:0] == job_r.br_hi);
  assign o_job_ready = !i_halt && (!job_vld_r || (w1_fire && w1_last));
  assign job_acc     = i_job_valid && o_job_ready;
  assign need_ld     = !cur_ok_r || i_job.cmd_first || (i_job.br_base != cur_sig_r.br) || !cur_same;
  // A new pixel group (or a new base table) invalidates every working cursor.
  assign pg_clear    = job_acc && (i_job.pg_first || need_ld);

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
      if (swap) begin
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
      .i_rst_n    (i_rst_n),
      .i_layer    (i_layer),
      .i_job      (job_r),
      .i_pass_br  (cur_sig_r.br),
      .i_job_first(job_first_r),
      .i_w1_fire  (w1_fire),
      .i_w2_valid (w2_vld_r),
      .i_w2_first (w2_first_r),
      .o_addr     (sc_cur)
  );

  // ------------------------------------------------------------ cursor valid bits
  // The valid bits and the epoch are control state, each with a parity bit kept with
  // every write (FIFO IDs FID_WSD_CURV and FID_WSD_EPOCH): the valid bits' even parity
  // toggles when a write-back sets a bit that was clear, the epoch's parity bit is a copy
  // toggled with it. A single-shot injection flips the parity bit of the next write.
  assign vld_set = i_wb_valid && (i_wb.epoch == epoch_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r     <= 1'b0;
      epoch_par_r <= 1'b0;
      ent_vld_r   <= '0;
      vld_par_r   <= 1'b0;
    end else if (i_flush) begin
      ent_vld_r <= '0;
      vld_par_r <= 1'b0;
    end else if (pg_clear) begin
      epoch_r     <= !epoch_r;
      epoch_par_r <= !epoch_par_r ^ i_inj_epoch;
      ent_vld_r   <= '0;
      vld_par_r   <= i_inj_curv;
    end else if (vld_set) begin
      ent_vld_r[i_wb.entry[EW-1:0]] <= 1'b1;
      vld_par_r                     <= vld_par_r ^ !ent_vld_r[i_wb.entry[EW-1:0]] ^ i_inj_curv;
    end
  end

  assign o_wr_curv    = !i_flush && (pg_clear || vld_set);
  assign o_wr_epoch   = !i_flush && pg_clear;
  // Both are checked in every cycle: every walk cycle reads a valid bit and every
  // write-back compares the epoch.
  assign o_perr_state = ((^ent_vld_r) != vld_par_r) || (epoch_r != epoch_par_r);

  // ------------------------------------------------------------ base tables
  // The job register's table: the current half if it holds the job's pass and image
  // (and the job is not its command's first), else the spare half if a load left that
  // pass and image there (a load for this job, or the preload of the next command's
  // first pass), which becomes current in one cycle (swap); else a load of the spare half
  // for the job. The image is compared on every field a load uses.
  /* verilator lint_off UNUSEDSIGNAL */  // image fields of the layer only
  function automatic logic sig_match(wsd_tsig_t t, layer_t l, logic [15:0] br, logic [7:0] cnt);
    return (t.br == br) && (t.cnt == cnt) && (t.ptr_base == l.wt_ptr_base) &&
        (t.col_base == l.wt_col_base) && (t.tiles == l.wt_tiles) &&
        (t.vbytes == l.wt_val_bytes) && (t.kc_total == l.kc_total);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign cur_same = sig_match(cur_sig_r, i_layer, cur_sig_r.br, cur_sig_r.cnt);
  assign sp_hit = job_vld_r && need_ld_r && sp_ok_r && !ld_busy && sig_match(
      sp_sig_r, i_layer, job_r.br_base, job_r.br_cnt
  );
  assign swap = sp_hit && !i_halt;
  // A load for the job starts once the engine is free; a running preload of another
  // pass is stopped for it (ld_cancel).
  assign ld_start = job_vld_r && need_ld_r && !sp_hit && !ld_busy && !ld_done && !i_halt;
  assign ld_cancel = job_vld_r && need_ld_r && ld_busy && ld_pre && !sig_match(
      ld_sig, i_layer, job_r.br_base, job_r.br_cnt
  );

  // Next command: the loop nest's first pass (E entries, E/2 with INT4 weights), loaded
  // once per announcement while the spare half is free and no job waits for a table.
  assign pe = pre_layer_r.wt_int4 ? 8'(NE / 2) : 8'(NE);
  assign pre_cnt = (pre_layer_r.br_total > 16'(pe)) ? pe : pre_layer_r.br_total[7:0];
  assign pre_start = pre_v_r && !pre_tried_r && !sp_ok_r && !ld_busy && !ld_done &&
      !(job_vld_r && need_ld_r) && (pre_cnt != '0) && !i_halt;

  always_ff @(posedge i_clk) begin
    pre_layer_r <= i_pre_layer;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pre_v_r     <= 1'b0;
      pre_tried_r <= 1'b0;
      cur_half_r  <= 1'b0;
      cur_ok_r    <= 1'b0;
      sp_ok_r     <= 1'b0;
    end else begin
      pre_v_r <= i_pre_valid;
      // A new announcement, a swap or a load for a job lets the preload run again.
      if (!pre_v_r || swap || ld_start) begin
        pre_tried_r <= 1'b0;
      end else if (pre_start) begin
        pre_tried_r <= 1'b1;
      end
      if (ld_start || pre_start) begin
        sp_ok_r <= 1'b0;
      end else if (ld_done && ld_ok) begin
        sp_ok_r <= 1'b1;
      end else if (swap) begin
        sp_ok_r <= 1'b0;
      end
      if (swap) begin
        cur_half_r <= !cur_half_r;
        cur_ok_r   <= 1'b1;
      end
    end
  end

  // The scale-record pass base (ri_wsd_sadr) follows the table's br_base through two
  // registers and the job's group base through a third: the walk waits three cycles
  // after a swap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sw_wait_r <= '0;
    end else if (swap) begin
      sw_wait_r <= 2'd3;
    end else if (sw_wait_r != '0) begin
      sw_wait_r <= sw_wait_r - 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ld_done) begin
      sp_sig_r <= ld_sig;
    end
    if (swap) begin
      cur_sig_r <= sp_sig_r;
    end
  end

  // ------------------------------------------------------------ base-table load
  ri_wsd_bload #(
      .CFG(CFG)
  ) u_bload (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_layer        (i_layer),
      .i_pre_layer    (pre_layer_r),
      .i_flush        (i_flush),
      .i_halt         (i_halt),
      .i_start        (ld_start),
      .i_br_base      (job_r.br_base),
      .i_br_cnt       (job_r.br_cnt),
      .i_pre_start    (pre_start),
      .i_pre_cnt      (pre_cnt),
      .i_cancel       (ld_cancel),
      .i_half         (!cur_half_r),
      .o_busy         (ld_busy),
      .o_pre          (ld_pre),
      .o_done         (ld_done),
      .o_ok           (ld_ok),
      .o_sig          (ld_sig),
      .o_ld_req_valid (o_ld_req_valid),
      .i_ld_req_ready (i_ld_req_ready),
      .o_ld_req_tag   (o_ld_req_tag),
      .i_ld_rsp_valid (i_ld_rsp_valid),
      .i_ld_rsp_tag   (i_ld_rsp_tag),
      .i_ld_rsp_data  (i_ld_rsp_data),
      .i_ld_rsp_poison(i_ld_rsp_poison),
      .o_bwe          (ld_bwe),
      .o_bwaddr       (ld_bwaddr),
      .o_bwbase       (ld_bwbase),
      .o_bwpar        (ld_bwpar),
      .o_cwe          (ld_cwe),
      .o_cwaddr       (ld_cwaddr),
      .o_cwcol        (ld_cwcol),
      .o_cwpar        (ld_cwpar),
      .o_err          (ld_err),
      .i_inj_cur      (i_inj_cur),
      .o_wr_cur       (ld_wr),
      .o_perr         (ld_perr),
      .o_idle         (ld_idle)
  );

  // ------------------------------------------------------------ cursor tables
  // Reads: the walk only (entry e of the current half). Writes: the load writes the
  // spare half's base and first-column entries, a write-back the working cursor. A
  // single-shot injection flips the parity bit of the field one write of the cycle
  // brings in (the load's first, else the write-back's). A working cursor is read only
  // after a write-back of the current pixel group set its valid bit, so no table is
  // cleared.
  assign ram_re    = w1_fire;
  assign ram_raddr = e_r[EW-1:0];
  assign o_wr_cur  = ld_wr || i_wb_valid;
  assign flip_work = i_inj_cur && i_wb_valid && !ld_wr;

  always_comb begin
    bt_wdata.base = ld_bwbase;
    bt_wdata.bpar = ld_bwpar;
    ct_wdata.col0 = ld_cwcol;
    ct_wdata.cpar = ld_cwpar;
    wt_wdata.work = '{tile: i_wb.tile, voff: i_wb.voff, ncol: i_wb.ncol};
    wt_wdata.wpar = (^{i_wb.tile, i_wb.voff, i_wb.ncol}) ^ flip_work;
  end

  // The tables keep macros (FORCE_MACRO: at Sensor-hub each is below the wrapper's
  // threshold).
  ri_ram_1r1w #(
      .WIDTH      ($bits(base_ent_t)),
      .DEPTH      (2 * NE),
      .FORCE_MACRO(1'b1)
  ) u_base_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr({cur_half_r, ram_raddr}),
      .o_rdata(bt_rd),
      .i_we   (ld_bwe),
      .i_waddr(ld_bwaddr),
      .i_wdata(bt_wdata)
  );

  ri_ram_1r1w #(
      .WIDTH      ($bits(col_ent_t)),
      .DEPTH      (2 * NE),
      .FORCE_MACRO(1'b1)
  ) u_col_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr({cur_half_r, ram_raddr}),
      .o_rdata(ct_rd),
      .i_we   (ld_cwe),
      .i_waddr(ld_cwaddr),
      .i_wdata(ct_wdata)
  );

  ri_ram_1r1w #(
      .WIDTH      ($bits(work_ent_t)),
      .DEPTH      (NE),
      .FORCE_MACRO(1'b1)
  ) u_work_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(wt_rd),
      .i_we   (i_wb_valid),
      .i_waddr(i_wb.entry[EW-1:0]),
      .i_wdata(wt_wdata)
  );

  assign base_rd  = bt_rd.base;
  assign base_par = bt_rd.bpar;
  assign col0_rd  = ct_rd.col0;
  assign col0_par = ct_rd.cpar;
  assign work_rd  = wt_rd.work;
  assign work_par = wt_rd.wpar;

  // Cursor entries are checked where they are used: the base entry by the walk (every
  // entry it tests), the working or the first-column entry when the walk selects it (a
  // first column exists only for a non-empty block row); the load checks its column
  // requests.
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
    if (ld_perr) begin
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
  assign w1_fire = job_vld_r && !need_ld_r && (sw_wait_r == '0) && !i_halt && !haz && space_ok;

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
    seg_nxt          = '0;
    seg_nxt.null_seg = !nonempty;
    seg_nxt.gend     = w2_job_r.gend;
    seg_nxt.saddr    = sc_cur;
    seg_nxt.entry    = w2_e_r;
    seg_nxt.brow     = w2_job_r.br_base + 16'(w2_e_r);
    seg_nxt.tile     = cur.tile;
    seg_nxt.tpos0    = TPOS_W'(cur.tile - base_rd.tile0);
    seg_nxt.tile_end = base_rd.tile_end;
    seg_nxt.voff     = cur.voff;
    seg_nxt.voff_end = base_rd.voff_end;
    seg_nxt.ncol     = cur.ncol;
    seg_nxt.kc0      = w2_job_r.kc0;
    seg_nxt.job_last = w2_last_r;
    seg_nxt.pg_last  = w2_job_r.pg_last;
    seg_nxt.buf_id   = w2_job_r.buf_id;
    seg_nxt.bank     = w2_job_r.bank;
    seg_nxt.epoch    = w2_epoch_r;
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
    if (ld_err.valid) begin
      o_err = ld_err;
    end
  end

  assign o_idle = !job_vld_r && !w2_vld_r && ld_idle && (if_cnt_r == '0) && !o_seg_valid;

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
  a_load_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!ld_bwe || ld_bwaddr[EW] != cur_half_r) && (!ld_cwe || ld_cwaddr[EW] != cur_half_r))
  else $error("ri_wsd_walker: a load writes the half being walked");
  a_swap_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |-> !ld_busy && !w1_fire)
  else $error("ri_wsd_walker: table swap during a load or a walk");
  a_wb_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_valid |->
      (if_cnt_r != '0 && if_ent_r[if_head_r] == i_wb.entry))
  else $error("ri_wsd_walker: write-back of a segment not in flight");
  a_entry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (w1_fire && !no_ent) |-> 32'(e_r) < NE)
  else $error("ri_wsd_walker: pass entry beyond the cursor tables");
  a_walk_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w1_fire |-> cur_ok_r)
  else $error("ri_wsd_walker: walk without a loaded table");
  a_ks_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w1_fire |-> (i_layer.ks_cols != '0 && 32'(i_layer.ks_cols) <= kslice_cols(
      CFG
  )))
  else $error("ri_wsd_walker: K-slice width outside 1 .. WIN_CH/4");
`endif

endmodule
