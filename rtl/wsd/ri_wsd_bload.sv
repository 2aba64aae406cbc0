// ri_wsd_bload: base-table load of the weight stream decoder's cursor walker. A load
// fills the spare half of the base and first-column tables (i_half) for one pass: for a
// job that waits for its table (i_start, fields from i_layer and the job; failed checks
// are reported), or ahead of the next command (i_pre_start, fields from i_pre_layer,
// first pass; nothing is reported: a failed preload only leaves the half unusable and the
// command's first job loads again and reports). Pointers: each pointer of the pass is
// read as the one scratchpad word that holds it (two words when it straddles one), one
// read per cycle, and checked when complete (POISON, PTR_BOUND, PTR_ORDER, VAL_BYTES of an
// empty block row); pointer b writes the base cursor of entry b-1 and, for a non-empty
// block row, queues its first-column read, which goes out ahead of the next pointer read
// (column-request queue, 8 entries, even parity). A returned first column is checked
// (POISON, COL_RANGE) and written to the first-column table; a column report waits until
// every pointer is checked, so reports keep the order pointers, then columns. i_cancel
// (a job needs the load engine) stops a preload: no new read, the queue dropped, the
// outstanding reads counted off. Parity: a single-shot injection (i_inj_cur) flips the
// parity bit of one write (base, first column, column request); a column request that
// fails its check is reported (o_perr). Handshakes: reads valid/ready, a read offered
// stays offered; responses in order. Latency: about br_cnt + 1 metadata-port cycles for
// the pointers plus one per non-empty block row, overlapped; o_done pulses at the end.
module ri_wsd_bload
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_wsd_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned EW = acc_entry_w(CFG)
) (
    input  logic                    i_clk,            // clock
    input  logic                    i_rst_n,          // synchronous reset, active low
    /* verilator lint_off UNUSEDSIGNAL */  // image bases and sizes only
    input  layer_t                  i_layer,          // layer of the running command
    input  layer_t                  i_pre_layer,      // layer of the next command
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_flush,          // drop the load
    input  logic                    i_halt,           // a check failed: stop
    // control from the walker
    input  logic                    i_start,          // load for the waiting job
    input  logic        [     15:0] i_br_base,        // its pass's block row of entry 0
    input  logic        [      7:0] i_br_cnt,         // its pass's entries
    input  logic                    i_pre_start,      // load the next command's first pass
    input  logic        [      7:0] i_pre_cnt,        // entries of that pass
    input  logic                    i_cancel,         // stop a preload
    input  logic                    i_half,           // table half to write
    output logic                    o_busy,           // a load runs
    output logic                    o_pre,            // it is a preload
    output logic                    o_done,           // the load ends this cycle
    output logic                    o_ok,             // with o_done: no check failed
    output wsd_tsig_t               o_sig,            // pass and image of the load
    // load reads on the metadata port
    output logic                    o_ld_req_valid,   // read offered
    input  logic                    i_ld_req_ready,   // read accepted
    output wsd_ld_tag_t             o_ld_req_tag,     // item address and kind
    input  logic                    i_ld_rsp_valid,   // read data returned
    input  wsd_ld_tag_t             i_ld_rsp_tag,     // tag of the returned read
    input  logic        [   WB-1:0] i_ld_rsp_data,    // word
    input  logic        [ NSUB-1:0] i_ld_rsp_poison,  // poison per 64-bit sub-word
    // table writes (the spare half)
    output logic                    o_bwe,            // base cursor write
    output logic        [     EW:0] o_bwaddr,         // {half, entry}
    output wsd_base_t               o_bwbase,         // base fields
    output logic                    o_bwpar,          // their parity bit
    output logic                    o_cwe,            // first-column write
    output logic        [     EW:0] o_cwaddr,         // {half, entry}
    output logic        [COL_W-1:0] o_cwcol,          // first column index
    output logic                    o_cwpar,          // its parity bit
    // status and parity
    output wsd_ferr_t               o_err,            // failed check (one cycle)
    input  logic                    i_inj_cur,        // flip one write of this cycle
    output logic                    o_wr_cur,         // a table or request write
    output logic                    o_perr,           // a column request failed its check
    output logic                    o_idle            // no load running, no read out
);

  localparam int unsigned WBY = CFG.WORD_BITS / 8;
  localparam int unsigned WBYW = $clog2(WBY);
  localparam int unsigned PW = ENT_W + 1;  // pointer index 0 .. entries
  localparam int unsigned CQ = 8;  // column-request queue
  localparam int unsigned CQW = $clog2(CQ + 1);

  typedef enum logic [1:0] {
    LS_IDLE   = 2'd0,  // no load
    LS_RUN    = 2'd1,  // pointer and first-column reads
    LS_CANCEL = 2'd2   // preload stopped: wait for its reads
  } ld_state_e;

  // Column request: entry and column-array byte address of its first tile.
  typedef struct packed {
    logic [ENT_W-1:0]  entry;
    logic [SPM_AW-1:0] addr;
  } creq_t;

  // ------------------------------------------------------------ state
  ld_state_e                   st_r;
  logic                        pre_r;  // the load is a preload (no reports)
  logic                        half_r;
  wsd_tsig_t                   sig_r;
  logic      [         PW-1:0] pi_r;  // pointers whose reads are all issued
  logic                        pi_hi_r;  // the straddling pointer pi_r has its first word issued
  logic      [         PW-1:0] pr_r;  // pointers complete
  logic      [            3:0] pin_r;  // pointers issued and not complete
  logic      [           31:0] ptile_r;  // tile half of a straddling pointer
  logic                        ptpois_r;
  logic      [           31:0] prev_tile_r;  // previous complete pointer
  logic      [           31:0] prev_voff_r;
  logic      [            4:0] out_r;  // load reads outstanding
  logic                        pend_r;  // a read offered and not yet accepted
  logic                        fail_r;  // a check of this load failed
  logic                        pcol_r;  // the pending read is a column read
  wsd_ferr_t                   cerr_r;  // first column report, held until the pointers end

  // ------------------------------------------------------------ combinational signals
  logic      [         PW-1:0] np;  // pointers of the pass
  logic      [     SPM_AW-1:0] paddr;  // byte address of pointer pi_r
  logic                        pstr;  // it straddles a word
  logic                        ptr_req;
  logic                        col_req;
  logic                        fire;
  logic                        ptrs_done;
  logic                        all_done;
  logic      [           31:0] rsp_dw0;  // dword at the response address
  logic      [           31:0] rsp_dw1;  // the next dword of the same word
  logic      [      COL_W-1:0] rsp_col;
  logic                        rsp_pois0;
  logic                        rsp_pois1;
  logic                        rsp_ptr;  // a pointer completes
  logic                        rsp_col_v;
  logic      [           31:0] cur_tile;
  logic      [           31:0] cur_voff;
  logic                        cur_pois;
  logic      [         PW-1:0] cur_idx;
  wsd_ferr_t                   err_ptr;
  wsd_ferr_t                   err_col;
  logic                        cq_push;
  creq_t                       cq_in;
  logic                        cq_ready;
  logic                        cq_valid;
  logic      [$bits(creq_t):0] cq_out;
  creq_t                       cq_head;
  logic      [        CQW-1:0] cq_count;
  logic                        cq_par;
  logic                        cq_flush;
  logic                        start;
  logic                        cancel;  // a preload stops this cycle
  logic                        fail_set;
  logic                        flip_b;
  logic                        flip_c;
  logic                        flip_q;

  // ------------------------------------------------------------ load FSM
  assign start     = (st_r == LS_IDLE) && !i_halt && (i_start || i_pre_start);
  // A preload is stopped only while no read of it is pending, so an offered read stays.
  assign cancel    = (st_r == LS_RUN) && pre_r && i_cancel && !pend_r;
  assign np        = PW'(sig_r.cnt) + PW'(1);
  assign ptrs_done = (pr_r == np);
  // A failed load ends once its reads are back; no further read is issued for it.
  assign all_done  = ((ptrs_done && !cq_valid) || fail_r) && (out_r == '0) && !pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      st_r <= LS_IDLE;
    end else begin
      case (st_r)
        LS_IDLE:   if (start) st_r <= LS_RUN;
        LS_RUN: begin
          if (cancel) begin
            st_r <= LS_CANCEL;
          end else if (all_done) begin
            st_r <= LS_IDLE;
          end
        end
        LS_CANCEL: if (out_r == '0) st_r <= LS_IDLE;
        default:   st_r <= LS_IDLE;
      endcase
    end
  end

  // Pass and image of the load, taken at its start; the read addresses and the checks
  // use these registers, so no unit input reaches the metadata port's address.
  always_ff @(posedge i_clk) begin
    if (start) begin
      pre_r  <= !i_start;
      half_r <= i_half;
      if (i_start) begin
        sig_r.br       <= i_br_base;
        sig_r.cnt      <= i_br_cnt;
        sig_r.ptr_base <= i_layer.wt_ptr_base;
        sig_r.col_base <= i_layer.wt_col_base;
        sig_r.tiles    <= i_layer.wt_tiles;
        sig_r.vbytes   <= i_layer.wt_val_bytes;
        sig_r.kc_total <= i_layer.kc_total;
      end else begin
        sig_r.br       <= '0;
        sig_r.cnt      <= i_pre_cnt;
        sig_r.ptr_base <= i_pre_layer.wt_ptr_base;
        sig_r.col_base <= i_pre_layer.wt_col_base;
        sig_r.tiles    <= i_pre_layer.wt_tiles;
        sig_r.vbytes   <= i_pre_layer.wt_val_bytes;
        sig_r.kc_total <= i_pre_layer.kc_total;
      end
    end
  end

  assign o_busy = (st_r != LS_IDLE);
  assign o_pre = pre_r;
  assign o_done = (st_r == LS_RUN) && all_done && !cancel;
  assign o_ok = !fail_r && !cerr_r.valid;
  assign o_sig = sig_r;

  // ------------------------------------------------------------ read requests
  // Column requests go first, so the queue drains; a pointer read is issued only while
  // the queue has room for every pointer in flight, so a completed pointer always finds
  // room. After a failed check (or a cancel) no new read starts; a read already offered
  // stays offered.
  assign paddr = sig_r.ptr_base + SPM_AW'({sig_r.br, 3'b000}) + SPM_AW'({pi_r, 3'b000});
  assign pstr = (paddr[WBYW-1:2] == '1);
  assign col_req = (st_r == LS_RUN) && (pend_r ? pcol_r : (cq_valid && !fail_r));
  assign ptr_req = (st_r == LS_RUN) && (pend_r ? !pcol_r : (!cq_valid && !fail_r &&
      (pi_r != np) && (32'(pin_r) + 32'(cq_count) < CQ)));
  assign o_ld_req_valid = pend_r || (!i_halt && !cancel && (col_req || ptr_req));
  assign fire = o_ld_req_valid && i_ld_req_ready;

  always_comb begin
    o_ld_req_tag = '0;
    if (col_req) begin
      o_ld_req_tag.kind  = LD_COL0;
      o_ld_req_tag.index = {1'b0, cq_head.entry};
      o_ld_req_tag.addr  = cq_head.addr;
    end else begin
      o_ld_req_tag.index = pi_r;
      if (!pstr) begin
        o_ld_req_tag.kind = LD_PTR_FULL;
        o_ld_req_tag.addr = paddr;
      end else if (!pi_hi_r) begin
        o_ld_req_tag.kind = LD_PTR_TILE;
        o_ld_req_tag.addr = paddr;
      end else begin
        o_ld_req_tag.kind = LD_PTR_VOFF;
        o_ld_req_tag.addr = paddr + SPM_AW'(4);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pi_r    <= '0;
      pi_hi_r <= 1'b0;
      pr_r    <= '0;
      pin_r   <= '0;
      out_r   <= '0;
      pend_r  <= 1'b0;
    end else begin
      if (start) begin
        pi_r    <= '0;
        pi_hi_r <= 1'b0;
        pr_r    <= '0;
        pin_r   <= '0;
      end else begin
        if (fire && !col_req && (!pstr || pi_hi_r)) begin
          pi_r    <= pi_r + 1'b1;
          pi_hi_r <= 1'b0;
        end else if (fire && !col_req) begin
          pi_hi_r <= 1'b1;
        end
        if (rsp_ptr) begin
          pr_r <= pr_r + 1'b1;
        end
        pin_r <= pin_r + 4'(fire && !col_req && (!pstr || pi_hi_r)) - 4'(rsp_ptr);
      end
      out_r  <= out_r + 5'(fire) - 5'(i_ld_rsp_valid);
      pend_r <= o_ld_req_valid && !i_ld_req_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ld_req_valid && !pend_r) begin
      pcol_r <= col_req;
    end
  end

  // ------------------------------------------------------------ responses
  always_comb begin
    rsp_dw0   = i_ld_rsp_data[32*i_ld_rsp_tag.addr[WBYW-1:2]+:32];
    // a whole pointer lies in its word, so its second dword is the next one of the word
    rsp_dw1   = i_ld_rsp_data[32*(WBYW-2)'(i_ld_rsp_tag.addr[WBYW-1:2]+1'b1)+:32];
    rsp_col   = i_ld_rsp_data[16*i_ld_rsp_tag.addr[WBYW-1:1]+:16];
    rsp_pois0 = i_ld_rsp_poison[0];
    rsp_pois1 = i_ld_rsp_poison[0];
    for (int s = 0; s < NSUB; s++) begin
      if (32'(i_ld_rsp_tag.addr[WBYW-1:0] >> 3) == s) begin
        rsp_pois0 = i_ld_rsp_poison[s];
      end
      if (((32'(i_ld_rsp_tag.addr[WBYW-1:0]) + 32'd4) >> 3) == s) begin
        rsp_pois1 = i_ld_rsp_poison[s];
      end
    end
  end

  assign rsp_ptr   = i_ld_rsp_valid && (st_r == LS_RUN) &&
      ((i_ld_rsp_tag.kind == LD_PTR_FULL) || (i_ld_rsp_tag.kind == LD_PTR_VOFF));
  assign rsp_col_v = i_ld_rsp_valid && (st_r == LS_RUN) && (i_ld_rsp_tag.kind == LD_COL0);

  always_ff @(posedge i_clk) begin
    if (i_ld_rsp_valid && i_ld_rsp_tag.kind == LD_PTR_TILE) begin
      ptile_r  <= rsp_dw0;
      ptpois_r <= rsp_pois0;
    end
    if (rsp_ptr) begin
      prev_tile_r <= cur_tile;
      prev_voff_r <= cur_voff;
    end
  end

  // The complete pointer of this response: both halves from one word, or the tile half
  // from the register and the value half from this word.
  always_comb begin
    cur_idx = i_ld_rsp_tag.index;
    if (i_ld_rsp_tag.kind == LD_PTR_FULL) begin
      cur_tile = rsp_dw0;
      cur_voff = rsp_dw1;
      cur_pois = rsp_pois0 || rsp_pois1;
    end else begin
      cur_tile = ptile_r;
      cur_voff = rsp_dw0;
      cur_pois = ptpois_r || rsp_pois0;
    end
  end

  // Pointer checks; entry b-1 is complete with pointer b.
  always_comb begin
    logic [15:0] brow;
    logic        first;
    err_ptr = '0;
    brow = sig_r.br + 16'(cur_idx);
    first = (cur_idx == '0);
    err_ptr.addr = (i_ld_rsp_tag.kind == LD_PTR_FULL) ? i_ld_rsp_tag.addr :
        i_ld_rsp_tag.addr - SPM_AW'(4);
    err_ptr.brow = brow;
    if (rsp_ptr) begin
      if (cur_pois) begin
        err_ptr.valid = 1'b1;
        err_ptr.check = FMT_POISON;
      end else if ((cur_tile > 32'(sig_r.tiles)) || (cur_voff > 32'(sig_r.vbytes))) begin
        err_ptr.valid = 1'b1;
        err_ptr.check = FMT_PTR_BOUND;
      end else if (!first && ((cur_tile < prev_tile_r) || (cur_voff < prev_voff_r))) begin
        err_ptr.valid = 1'b1;
        err_ptr.check = FMT_PTR_ORDER;
      end else if (!first && (cur_tile == prev_tile_r) && (cur_voff != prev_voff_r)) begin
        err_ptr.valid = 1'b1;
        err_ptr.check = FMT_VAL_BYTES;
        err_ptr.brow  = brow - 16'd1;
      end
    end
  end

  // Base cursor of entry b-1 and, for a non-empty block row, its first-column request.
  assign o_bwe = rsp_ptr && (cur_idx != '0) && !err_ptr.valid && !fail_r;
  assign o_bwaddr = {half_r, EW'(cur_idx - 1'b1)};
  assign o_bwbase = '{
          tile0: prev_tile_r[TIDX_W-1:0],
          voff0: prev_voff_r[VOFF_W-1:0],
          tile_end: cur_tile[TIDX_W-1:0],
          voff_end: cur_voff[VOFF_W-1:0]
      };

  assign cq_push = o_bwe && (prev_tile_r < cur_tile);
  assign cq_in.entry = ENT_W'(cur_idx - 1'b1);
  assign cq_in.addr = sig_r.col_base + SPM_AW'({prev_tile_r[TIDX_W-1:0], 1'b0});

  // First column index checks; a report waits in cerr_r until every pointer is checked.
  always_comb begin
    err_col      = '0;
    err_col.addr = i_ld_rsp_tag.addr;
    err_col.brow = sig_r.br + 16'(i_ld_rsp_tag.index);
    if (rsp_col_v) begin
      if (rsp_pois0) begin
        err_col.valid = 1'b1;
        err_col.check = FMT_POISON;
      end else if (rsp_col >= sig_r.kc_total) begin
        err_col.valid = 1'b1;
        err_col.check = FMT_COL_RANGE;
      end
    end
  end

  assign o_cwe    = rsp_col_v && !err_col.valid;
  assign o_cwaddr = {half_r, i_ld_rsp_tag.index[EW-1:0]};
  assign o_cwcol  = rsp_col;

  // A pointer report, a failed column request or the held column report (once every
  // pointer is checked) fails the load.
  assign fail_set = err_ptr.valid || o_perr || (cerr_r.valid && ptrs_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || start) begin
      fail_r <= 1'b0;
      cerr_r <= '0;
    end else begin
      if (fail_set) begin
        fail_r <= 1'b1;
      end
      if (err_col.valid && !cerr_r.valid) begin
        cerr_r <= err_col;
      end
    end
  end

  // ------------------------------------------------------------ column-request queue
  // One write of the cycle takes a single-shot flip: the base write, else the column
  // write, else the queue push.
  assign flip_b   = i_inj_cur && o_bwe;
  assign flip_c   = i_inj_cur && o_cwe && !o_bwe;
  assign flip_q   = i_inj_cur && cq_push && !o_bwe && !o_cwe;
  assign o_bwpar  = (^o_bwbase) ^ flip_b;
  assign o_cwpar  = (^rsp_col) ^ flip_c;
  assign o_wr_cur = o_bwe || o_cwe || cq_push;
  assign cq_flush = i_flush || start || cancel || (st_r == LS_CANCEL);

  ri_fifo #(
      .WIDTH($bits(creq_t) + 1),
      .DEPTH(CQ)
  ) u_cq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (cq_flush),
      .i_push_valid(cq_push && !cq_flush),
      .o_push_ready(cq_ready),
      .i_push_data ({(^cq_in) ^ flip_q, cq_in}),
      .o_pop_valid (cq_valid),
      .i_pop_ready (fire && col_req),
      .o_pop_data  (cq_out),
      .o_count     (cq_count),
      .o_parity_err(cq_par)
  );

  assign cq_head = cq_out[$bits(creq_t)-1:0];
  // The head is checked when its read is issued; a failed entry is not used as it stands
  // (the decoder halts at the report).
  assign o_perr  = fire && col_req && (^cq_out);

  // ------------------------------------------------------------ status
  // Reports only for a load of a waiting job: pointers as they complete, the held column
  // report once every pointer is checked.
  always_comb begin
    o_err = '0;
    if (!pre_r && st_r == LS_RUN) begin
      if (err_ptr.valid && !fail_r) begin
        o_err = err_ptr;
      end else if (cerr_r.valid && ptrs_done && !fail_r) begin
        o_err = cerr_r;
      end
    end
  end

  assign o_idle = (st_r == LS_IDLE) && (out_r == '0);

`ifndef SYNTHESIS
  // cq_par (the FIFO's own check of the popped entry) equals the check above.
  logic unused_par;
  assign unused_par = cq_par;
  a_ld_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_ld_req_valid && !i_ld_req_ready) |=> o_ld_req_valid)
  else $error("ri_wsd_bload: load request withdrawn");
  a_cq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cq_push && !cq_flush) |-> cq_ready)
  else $error("ri_wsd_bload: column-request queue overflow");
  a_one_shot_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({flip_b, flip_c, flip_q}))
  else $error("ri_wsd_bload: one flip applied to two writes");
  a_rsp_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ld_rsp_valid |-> out_r != '0)
  else $error("ri_wsd_bload: load response without a read");
`endif

endmodule
