// ri_vpp_param: per-channel parameter prefetch and PWL table load. On i_start it reads
// first the 64-entry PWL table when i_tbl_load is set (512 bytes from i_tbl_base, written
// into the table registers on o_tbl_wr_*), then the words holding the i_nrec 16-byte
// records from i_base, as fast as the read port arbiter takes them (i_rd_ready, with the
// read kind as tag; i_acc marks the port's acceptance, SPM_RD_LAT cycles before the
// response). Record reads are limited by a credit (reads in flight + words held <= FIFO
// depth); table reads need no room. Records leave in order on o_rec_* (first-word
// fall-through). WORD_BITS >= 128: WORD_BITS/128 records per word; WORD_BITS = 64: two
// words per record, one record per two cycles at most. A record is poisoned when a
// sub-word it came from is, or fails its parity (FIFO ID 16, one bit per sub-word over
// data and poison; a failing word reports once on o_perr). Record cache (WORD_BITS >= 128,
// a RAM of one pass's record words with their poison and parity): a job with the cached
// pass's first word and word count, other than a command's first job (i_first), takes its
// words from it, one per cycle under the same credit, and reads no record; any other job
// reads and refills it. i_flush drops the FIFO, the cache and the tracked reads.
// The job fields are registered first: the first read is offered one cycle after i_start.
// Latency: first record SPM_RD_LAT + 1 cycles after its read is accepted (three cycles
// after i_start from the cache); the table is complete before the first record.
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
    input  logic                   i_first,          // with i_start: the command's first job
    input  logic      [SPM_AW-1:0] i_base,           // byte address of the first record
    input  logic      [       9:0] i_nrec,           // records of the job, 1..pass_channels
    input  logic                   i_tbl_load,       // with i_start: load the PWL table first
    input  logic      [SPM_AW-1:0] i_tbl_base,       // byte address of table entry 0
    // requester port of the shared scratchpad read port
    output logic                   o_rd_valid,
    input  logic                   i_rd_ready,
    output logic      [    WA-1:0] o_rd_addr,
    output logic                   o_rd_tag,         // the read is a table read
    input  logic                   i_acc,            // the port accepted a read of ours
    input  logic                   i_acc_tag,        // ... its tag
    input  logic      [    WB-1:0] i_rd_rsp_data,    // response bus (every requester)
    input  logic      [  NSUB-1:0] i_rd_rsp_poison,
    output logic                   o_rsp_mine,       // this cycle's response is this reader's
    output logic                   o_rsp_store,      // a record word enters the FIFO (ID 16)
    input  logic                   i_rsp_flip,       // store it with inverted parity
    // table words
    output logic                   o_tbl_wr,         // a table word arrived
    output logic      [       7:0] o_tbl_wr_idx,     // entry index of its sub-word 0 (signed)
    output logic      [    WB-1:0] o_tbl_wr_data,
    output logic      [  NSUB-1:0] o_tbl_wr_poison,
    // records
    output logic                   o_rec_valid,
    output ch_param_t              o_rec,
    output logic                   o_rec_poison,     // poisoned, or failed its parity check
    output logic                   o_perr,           // a presented record failed parity
    input  logic                   i_rec_pop,
    output logic                   o_busy,           // reads, records or tracked reads pending
    output logic                   o_rd_busy         // tracked reads pending (incl. discarded)
);

  localparam int unsigned LB = $clog2(NBY);  // byte-in-word bits
  localparam int unsigned DEPTH = 4;  // response FIFO words
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RPW = (WB >= 128) ? WB / 128 : 1;  // records per word
  localparam int unsigned SLOT_W = (RPW > 1) ? $clog2(RPW) : 1;
  localparam int unsigned FW = WB + 2 * NSUB;  // data, poison, parity per sub-word
  localparam int unsigned LAT = SPM_RD_LAT;
  localparam int unsigned TBL_BYTES = PWL_ENTRIES * PWL_ENT_BYTES;
  localparam int unsigned SUB_B = SUB_BITS / 8;
  localparam bit CACHE = (WB >= 128);  // records of a pass kept for its later jobs
  localparam int unsigned CD = (ACC_ROWS * acc_entries(CFG) + RPW - 1) / RPW;  // words
  localparam int unsigned CAW = clog2(CD);

  // ------------------------------------------------------------ start register
  // The job's fields are registered before the word-count arithmetic, the cache key
  // compare and the counters: no input of the unit reaches that logic in the cycle it
  // arrives (the fields come from the job handshake and the layer). The job's first read
  // is offered one cycle after i_start.
  logic              st_r;  // i_start one cycle later
  /* verilator lint_off UNUSEDSIGNAL */  // used by the record cache only
  logic              st_first_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SPM_AW-1:0] st_base_r;
  logic [       9:0] st_nrec_r;
  logic              st_tbl_load_r;
  logic [SPM_AW-1:0] st_tbl_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      st_r <= 1'b0;
    end else begin
      st_r <= i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      st_first_r    <= i_first;
      st_base_r     <= i_base;
      st_nrec_r     <= i_nrec;
      st_tbl_load_r <= i_tbl_load;
      st_tbl_base_r <= i_tbl_base;
    end
  end

  // ------------------------------------------------------------ read issue
  logic [    WA-1:0] raddr_r;  // next word to read
  logic [    WA-1:0] rec_waddr_r;  // first record word (read after the table)
  logic [      10:0] rwords_r;  // record words still to read
  logic [       7:0] twords_r;  // table words still to read
  logic [ CNT_W-1:0] rec_infl_r;  // record reads accepted, response not yet arrived
  logic [ CNT_W-1:0] fifo_cnt;
  logic              rd_acc;
  logic              rd_tbl;  // the offered read is a table read
  /* verilator lint_off UNUSEDSIGNAL */  // only their word-address bits are used
  logic [SPM_AW-1:0] last_byte;
  logic [SPM_AW-1:0] tbl_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      10:0] nwords;
  logic [       7:0] ntwords;
  logic              c_hit;  // with st_r: the job's records are cached
  logic              c_rd;  // a cache word is read this cycle
  logic              c_rsp;  // a cache word arrives (RAM read data) this cycle
  logic              c_busy;  // cache words still to read or arriving

  // Words spanned: from the first record's word to the last record's last byte.
  assign last_byte  = st_base_r + SPM_AW'({st_nrec_r, 4'h0}) - SPM_AW'(1);
  assign nwords     = 11'(last_byte[SPM_AW-1:LB]) - 11'(st_base_r[SPM_AW-1:LB]) + 11'd1;
  assign tbl_last   = st_tbl_base_r + SPM_AW'(TBL_BYTES - 1);
  assign ntwords    = 8'(tbl_last[SPM_AW-1:LB] - st_tbl_base_r[SPM_AW-1:LB]) + 8'd1;

  assign rd_tbl     = (twords_r != '0);
  assign o_rd_valid = rd_tbl || ((rwords_r != '0) && ((32'(rec_infl_r) + 32'(fifo_cnt)) < DEPTH));
  assign o_rd_addr  = raddr_r;
  assign o_rd_tag   = rd_tbl;
  assign rd_acc     = o_rd_valid && i_rd_ready;  // handed to the port register

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rwords_r <= '0;
      twords_r <= '0;
    end else if (i_flush) begin
      rwords_r <= '0;
      twords_r <= '0;
    end else if (st_r) begin
      rwords_r <= c_hit ? 11'd0 : nwords;
      twords_r <= st_tbl_load_r ? ntwords : 8'd0;
    end else if (rd_acc) begin
      if (rd_tbl) begin
        twords_r <= twords_r - 8'd1;
      end else begin
        rwords_r <= rwords_r - 11'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (st_r) begin
      raddr_r     <= st_tbl_load_r ? WA'(st_tbl_base_r[SPM_AW-1:LB]) : WA'(st_base_r[SPM_AW-1:LB]);
      rec_waddr_r <= WA'(st_base_r[SPM_AW-1:LB]);
    end else if (rd_acc) begin
      // After the last table word the records follow from their own first word.
      raddr_r <= (rd_tbl && twords_r == 8'd1) ? rec_waddr_r : raddr_r + WA'(1);
    end
  end

  // ------------------------------------------------------------ response tracking
  // Stage k holds the read the port accepted k cycles ago: valid (for o_rd_busy), keep
  // (cleared by a flush) and kind. Stage LAT is the cycle of its response. in_port_r: a
  // read handed off waits in the port register (at most one).
  logic         in_port_r;
  logic [LAT:1] trk_vld_r;
  logic [LAT:1] trk_keep_r;
  logic [LAT:1] trk_tbl_r;
  logic         rsp_rec;  // a record word arrives
  logic         rsp_tbl;  // a table word arrives

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_vld_r  <= '0;
      trk_keep_r <= '0;
    end else begin
      trk_vld_r[1]  <= i_acc;
      trk_keep_r[1] <= i_acc && !i_flush;
      for (int unsigned k = 2; k <= LAT; k++) begin
        trk_vld_r[k]  <= trk_vld_r[k-1];
        trk_keep_r[k] <= trk_keep_r[k-1] && !i_flush;
      end
    end
  end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_port_r <= 1'b0;
    end else begin
      in_port_r <= (in_port_r && !i_acc) || rd_acc;
    end
  end
  always_ff @(posedge i_clk) begin
    trk_tbl_r[1] <= i_acc_tag;
    for (int unsigned k = 2; k <= LAT; k++) begin
      trk_tbl_r[k] <= trk_tbl_r[k-1];
    end
  end

  assign o_rsp_mine = trk_vld_r[LAT];
  assign rsp_rec    = trk_keep_r[LAT] && !trk_tbl_r[LAT] && !i_flush;
  assign rsp_tbl    = trk_keep_r[LAT] && trk_tbl_r[LAT] && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_infl_r <= '0;
    end else if (i_flush) begin
      rec_infl_r <= '0;
    end else begin
      rec_infl_r <= rec_infl_r + CNT_W'(rd_acc && !rd_tbl) + CNT_W'(c_rd) - CNT_W'(rsp_rec)
          - CNT_W'(c_rsp);
    end
  end

  // ------------------------------------------------------------ table words
  // Entry index of the arriving word's sub-word 0: starts at minus the sub-word offset of
  // the table inside its first word and advances by NSUB per table word.
  logic [7:0] tbl_idx_r;

  always_ff @(posedge i_clk) begin
    if (st_r) begin
      tbl_idx_r <= 8'(0) - 8'(st_tbl_base_r[LB-1:0] / SUB_B);
    end else if (rsp_tbl) begin
      tbl_idx_r <= tbl_idx_r + 8'(NSUB);
    end
  end

  assign o_tbl_wr        = rsp_tbl;
  assign o_tbl_wr_idx    = tbl_idx_r;
  assign o_tbl_wr_data   = i_rd_rsp_data;
  assign o_tbl_wr_poison = i_rd_rsp_poison;

  // ------------------------------------------------------------ response FIFO
  logic            fifo_push_ready;
  logic            fifo_valid;
  logic            fifo_pop;
  logic [  FW-1:0] fifo_data;
  logic [NSUB-1:0] push_par;  // even parity of each sub-word with its poison bit
  logic [NSUB-1:0] head_perr;  // head word sub-word fails its parity check

  always_comb begin
    for (int unsigned j = 0; j < NSUB; j++) begin
      push_par[j]  = ^{i_rd_rsp_data[SUB_BITS*j+:SUB_BITS], i_rd_rsp_poison[j]} ^ i_rsp_flip;
      head_perr[j] = ^{fifo_data[SUB_BITS*j+:SUB_BITS], fifo_data[WB+j], fifo_data[WB+NSUB+j]};
    end
  end
  logic            fifo_push;
  logic [  FW-1:0] fifo_in;
  logic [  FW-1:0] c_rdata;  // cache word: {parity, poison, data}
  /* verilator lint_off UNUSEDSIGNAL */  // used by the record cache only
  logic [NSUB-1:0] rsp_par;  // parity of the arriving word, not inverted
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned j = 0; j < NSUB; j++) begin
      rsp_par[j] = ^{i_rd_rsp_data[SUB_BITS*j+:SUB_BITS], i_rd_rsp_poison[j]};
    end
  end

  // A word enters the FIFO from the scratchpad or from the cache (never both in a cycle:
  // a job takes its records from one of them); either way an injection inverts the
  // parity of the word stored in the FIFO.
  assign fifo_push = rsp_rec || c_rsp;
  assign fifo_in = c_rsp ? {c_rdata[FW-1-:NSUB] ^ {NSUB{i_rsp_flip}}, c_rdata[WB+NSUB-1:0]}
                         : {push_par, i_rd_rsp_poison, i_rd_rsp_data};
  assign o_rsp_store = fifo_push;
  logic fifo_perr;

  ri_fifo #(
      .WIDTH (FW),
      .DEPTH (DEPTH),
      .PARITY(1'b0)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(fifo_push),
      .o_push_ready(fifo_push_ready),
      .i_push_data (fifo_in),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (fifo_pop),
      .o_pop_data  (fifo_data),
      .o_count     (fifo_cnt),
      .o_parity_err(fifo_perr)
  );

  // ------------------------------------------------------------ record cache
  if (CACHE) begin : g_cache
    logic           key_v_r;  // the cache holds the words of the pass named by the key
    logic [ WA-1:0] key_addr_r;  // first record word of that pass
    logic [   10:0] key_n_r;  // its word count
    logic           fill_r;  // the job's record words are written into the cache
    logic [CAW-1:0] fidx_r;  // cache entry of the next arriving record word
    logic [   10:0] crd_r;  // cache words still to read (a cached job)
    logic [CAW-1:0] cidx_r;  // next cache word to read
    logic           c_rsp_r;  // the RAM read data is valid
    logic           c_wr;

    assign c_hit = key_v_r && !st_first_r && (key_addr_r == WA'(st_base_r[SPM_AW-1:LB]))
                && (key_n_r == nwords);
    assign c_rd = (crd_r != '0) && ((32'(rec_infl_r) + 32'(fifo_cnt)) < DEPTH);
    assign c_wr = fill_r && rsp_rec;
    assign c_rsp = c_rsp_r && !i_flush;
    assign c_busy = (crd_r != '0) || c_rsp_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        key_v_r <= 1'b0;
        fill_r  <= 1'b0;
        crd_r   <= '0;
        c_rsp_r <= 1'b0;
      end else begin
        c_rsp_r <= c_rd;
        if (st_r) begin
          crd_r <= c_hit ? nwords : 11'd0;
          if (!c_hit) begin
            // a pass that does not fit is not cached
            key_v_r <= (32'(nwords) <= CD);
            fill_r  <= (32'(nwords) <= CD);
          end
        end else if (c_rd) begin
          crd_r <= crd_r - 11'd1;
        end
        if (c_wr && 32'(fidx_r) == CD - 1) begin
          fill_r <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (st_r) begin
        cidx_r <= '0;
        fidx_r <= '0;
        if (!c_hit) begin
          key_addr_r <= WA'(st_base_r[SPM_AW-1:LB]);
          key_n_r    <= nwords;
        end
      end else begin
        if (c_rd) cidx_r <= cidx_r + CAW'(1);
        if (c_wr) fidx_r <= fidx_r + CAW'(1);
      end
    end

    // The cache keeps the words' true parity; an injection applies to the FIFO only.
    ri_ram_1p #(
        .WIDTH(FW),
        .DEPTH(CD)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (c_rd || c_wr),
        .i_we   (c_wr),
        .i_addr (c_wr ? fidx_r : cidx_r),
        .i_wdata({rsp_par, i_rd_rsp_poison, i_rd_rsp_data}),
        .o_rdata(c_rdata)
    );

`ifndef SYNTHESIS
    a_cache_port :  // a job fills the cache or reads it, never both
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(c_rd && c_wr));
    a_cache_src :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(c_rsp && rsp_rec));
`endif
  end else begin : g_no_cache
    assign c_hit   = 1'b0;
    assign c_rd    = 1'b0;
    assign c_rsp   = 1'b0;
    assign c_busy  = 1'b0;
    assign c_rdata = '0;
  end

  // ------------------------------------------------------------ record extraction
  logic [9:0] rrec_r;  // records still to present

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rrec_r <= '0;
    end else if (i_flush) begin
      rrec_r <= '0;
    end else if (st_r) begin
      rrec_r <= st_nrec_r;
    end else if (o_rec_valid && i_rec_pop) begin
      rrec_r <= rrec_r - 10'd1;
    end
  end

  if (WB >= 128) begin : g_wide
    // Slot of the next record inside the head word.
    logic [SLOT_W-1:0] slot_r;
    logic [     127:0] rec_bits;
    logic              rec_pois;
    logic              rec_perr;
    logic              rec_last;

    assign rec_last = (rrec_r == 10'd1);

    always_comb begin
      rec_bits = fifo_data[127:0];
      rec_pois = |fifo_data[WB+:2];
      rec_perr = |head_perr[1:0];
      for (int unsigned s = 0; s < RPW; s++) begin
        if (32'(slot_r) == s) begin
          rec_bits = fifo_data[128*s+:128];
          rec_pois = |fifo_data[WB+2*s+:2];
          rec_perr = |head_perr[2*s+:2];
        end
      end
    end

    if (RPW > 1) begin : g_slot
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          slot_r <= '0;
        end else if (st_r) begin
          slot_r <= SLOT_W'(st_base_r[LB-1:4]);
        end else if (o_rec_valid && i_rec_pop) begin
          slot_r <= (32'(slot_r) == RPW - 1) ? '0 : slot_r + SLOT_W'(1);
        end
      end
    end else begin : g_one
      assign slot_r = '0;
    end

    // A failing head word is reported once, at the first of its records presented.
    logic rep_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rep_r <= 1'b0;
      end else if (i_flush || st_r || fifo_pop) begin
        rep_r <= 1'b0;
      end else if (o_perr) begin
        rep_r <= 1'b1;
      end
    end

    assign o_rec_valid  = fifo_valid && (rrec_r != '0);
    assign o_rec        = ch_param_t'(rec_bits);
    assign o_rec_poison = rec_pois || rec_perr;
    assign o_perr       = o_rec_valid && i_rec_pop && rec_perr && !rep_r;
    // The head word is done after its last slot or the job's last record.
    assign fifo_pop     = o_rec_valid && i_rec_pop && ((32'(slot_r) == RPW - 1) || rec_last);
  end else begin : g_narrow
    // WORD_BITS = 64: the first word of a record waits in a register for the second.
    logic [63:0] low_r;
    logic        low_pois_r;
    logic        low_perr_r;
    logic        have_low_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        have_low_r <= 1'b0;
      end else if (i_flush || st_r) begin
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
        low_perr_r <= head_perr[0];
      end
    end

    assign o_rec_valid = fifo_valid && have_low_r && (rrec_r != '0);
    assign o_rec = ch_param_t'({fifo_data[63:0], low_r});
    assign o_rec_poison = fifo_data[WB] | low_pois_r | head_perr[0] | low_perr_r;
    assign o_perr = o_rec_valid && i_rec_pop && (head_perr[0] || low_perr_r);
    assign fifo_pop = (fifo_valid && !have_low_r && (rrec_r != '0)) || (o_rec_valid && i_rec_pop);
  end

  assign o_busy = st_r || (rwords_r != '0) || (twords_r != '0) || in_port_r || (|trk_vld_r)
      || fifo_valid || c_busy;
  assign o_rd_busy = in_port_r || (|trk_vld_r);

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
  a_acc_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_acc |-> in_port_r)
  else $error("ri_vpp_param: a read accepted that was not handed off");
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_rec |-> fifo_push_ready)
  else $error("ri_vpp_param: response arrived without FIFO room");
  a_no_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fifo_perr)
  else $error("ri_vpp_param: parity error from a FIFO built without parity");
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (!st_r && rwords_r == '0 && twords_r == '0 && rrec_r == '0))
  else $error("ri_vpp_param: job started while records are pending");
  a_base_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (i_base[3:0] == 4'h0 && i_nrec != '0 && (!i_tbl_load || i_tbl_base[3:0] == '0)))
  else $error("ri_vpp_param: parameter records must be 16-byte aligned and non-empty");
`endif

endmodule
