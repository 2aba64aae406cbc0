// ri_spm_bank: one scratchpad bank. Each 64-bit sub-word lives in its own ri_ram_1p of
// {check[7:0], poison, data[63:0]} codewords with its own enable. The bank arbiter picks
// one requester per cycle and drives the RAMs in the grant cycle.
// Read pipeline (fixed, no stalls): grant cycle t reads the RAMs, t+1 registers the RAM
// output, t+2 decodes and corrects into the return register, o_ret_* valid in t+3.
// Writes: full sub-words are written in the grant cycle (codewords encoded per port);
// partial sub-words are read in t, merged with the write bytes, re-encoded and written in
// t+3; the bank takes no grant in t+1..t+3.
// Correct-on-read: a read with a corrected or uncorrectable sub-word pushes a write-back
// entry in t+3, written in a cycle with no grant and no merge write; a requester write
// to the word in between makes it stale (dropped). An uncorrectable word is reported
// once through the error queue (o_err_*, valid/ready) with the requester that read it,
// and rewritten poisoned. The queue cannot overflow: a request is eligible only while
// queued reports plus reads in flight are fewer than ERRQ_DEPTH (o_rd_room), or when it
// is known to read nothing (i_req_nord, from registers of the top).
// Injection: i_inj_apply XORs i_inj_mask into the first written sub-word of the write
// granted in the same cycle (in t+3 when that sub-word is read-modify-written).
// Write pending (o_wr_pend[k]): a read-modify-write of requester k granted in t is
// pending in t+1..t+3 and, when its read half is uncorrectable, while its report is
// queued; o_err_wr tags a queued write report, o_err_port names the requester.
module ri_spm_bank
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned N = SPM_REQS,
    localparam int unsigned IDX_W = $clog2(N),
    localparam int unsigned NSUB = subwords(CFG),
    localparam int unsigned NBY = word_bytes(CFG),
    localparam int unsigned LA = spm_waddr_w(CFG) - spm_bank_w(CFG),
    localparam int unsigned DPW = SUB_BITS + 1,  // protected bits {poison, data}
    localparam int unsigned CWB = SUB_BITS + 1 + SUB_CHK  // stored codeword bits
) (
    input logic i_clk,  // clock
    input logic i_rst_n,  // synchronous reset, active low
    // requests addressed to this bank, indexed by requester (SPM_P_*)
    input logic [N-1:0] i_req,  // request valid for this bank
    input logic [N-1:0] i_promoted,  // requester is promoted
    input logic [N-1:0] i_req_we,  // write
    input logic [N-1:0] i_req_nord,  // request known to read nothing (from registers)
    input logic [N-1:0][LA-1:0] i_req_addr,  // bank-local word address
    input logic [N-1:0][NSUB-1:0][CWB-1:0] i_req_cw,  // encoded write sub-words
    input logic [N-1:0][NBY-1:0] i_req_wstrb,  // byte strobes
    output logic [N-1:0] o_grant,  // request accepted
    // error injection
    output logic o_wr_grant,  // a write with strobes granted
    input logic i_inj_apply,  // inject into that write
    input logic [CWB-1:0] i_inj_mask,  // codeword bits to flip
    // read return, valid SPM_RD_LAT cycles after the read grant
    output logic [NSUB-1:0][SUB_BITS-1:0] o_ret_data,  // corrected data
    output logic [NSUB-1:0] o_ret_poison,  // poison or uncorrectable
    output logic o_ce,  // this read corrected a sub-word
    // uncorrectable-error reports
    output logic o_err_valid,  // report queued
    input logic i_err_ready,  // report taken
    output logic o_err_scrub,  // found by the scrubber
    output logic [LA-1:0] o_err_addr,  // bank-local word address
    output logic [SUB_CHK-1:0] o_err_syndrome,  // syndrome of the sub-word
    output logic [7:0] o_err_sub,  // lowest failing sub-word
    output logic o_err_wr,  // found by the read half of a requester's write
    output logic [IDX_W-1:0] o_err_port,  // requester whose read or write found it
    output logic o_rd_room,  // error queue has room for one more read (from registers)
    // write error reports still to come, per requester (from registers)
    output logic [N-1:0] o_wr_pend  // a granted write may still raise or hold a report
);

  localparam int unsigned SBY = SUB_BITS / 8;  // bytes per sub-word
  localparam int unsigned DEPTH = spm_bank_depth(CFG);
  localparam int unsigned WBQ_DEPTH = 2;
  // Every read in flight (t+1..t+3) may push a report: one entry more than the read
  // pipeline holds lets reads run back to back while the queue is empty.
  localparam int unsigned ERRQ_DEPTH = SPM_RD_LAT + 1;
  localparam int unsigned ERRQ_CNT_W = $clog2(ERRQ_DEPTH + 1);
  localparam int unsigned POISON_BIT = SUB_BITS;  // poison position in a codeword
  localparam int unsigned ERR_W = 1 + LA + SUB_CHK + 8 + 1 + IDX_W;
  localparam int unsigned PEND_W = $clog2(ERRQ_DEPTH + 1);  // queued write reports

  // Read-modify-write busy counter: loaded at the grant, the write happens at RMW_WR.
  localparam logic [1:0] RMW_START = 2'd3;
  localparam logic [1:0] RMW_WR = 2'd1;

  typedef enum logic [1:0] {
    RD_PORT  = 2'd0,  // requester port read: result returned to the port
    RD_SCRUB = 2'd1,  // scrubber read: no return
    RD_RMW   = 2'd2   // read half of a read-modify-write: merged and written in t+3
  } rd_kind_e;

  // One read in flight. stale: a requester write to the word was granted after the read.
  // dup: the word's error was already handled (reported or rewritten) by another read.
  typedef struct packed {
    logic             valid;
    rd_kind_e         kind;
    logic             stale;
    logic             dup;
    logic [NSUB-1:0]  mask;   // sub-words read
    logic [IDX_W-1:0] port;   // requester of the read or read-modify-write
    logic [LA-1:0]    addr;
  } rd_stage_t;

  // ------------------------------------------------------------ signals
  logic      [           1:0]               rmw_cnt_r;
  logic      [           1:0]               rmw_cnt_nxt;
  logic                                     bank_avail;
  logic                                     rmw_wr;
  logic      [         N-1:0]               elig;
  logic                                     wb_force;
  logic      [     IDX_W-1:0]               gnt_idx;
  logic                                     gnt_any;
  logic                                     gnt_we;
  logic      [        LA-1:0]               gnt_addr;
  logic      [      NSUB-1:0][     CWB-1:0] gnt_cw;
  logic      [       NBY-1:0]               gnt_strb;
  logic      [      NSUB-1:0]               sub_any;
  logic      [      NSUB-1:0]               sub_full;
  logic                                     gnt_rd;
  logic      [      NSUB-1:0]               gnt_wr_sub;
  logic      [      NSUB-1:0]               gnt_part;
  logic                                     gnt_rmw;
  logic      [      NSUB-1:0]               inj_sub;
  logic                                     mark_wr;

  logic      [        LA-1:0]               rmw_addr_r;
  logic      [      NSUB-1:0]               rmw_part_r;
  logic      [      NSUB-1:0]               rmw_inj_r;
  logic      [       NBY-1:0]               rmw_strb_r;
  logic      [      NSUB-1:0][     DPW-1:0] rmw_data_r;
  logic      [      NSUB-1:0][     DPW-1:0] merged;
  logic      [     IDX_W-1:0]               rmw_port_r;
  logic      [ERRQ_CNT_W-1:0]               errq_cnt;
  logic      [ERRQ_CNT_W-1:0]               errq_used;
  logic                                     rd_room;
  logic      [         N-1:0][  PEND_W-1:0] wpend_cnt_r;
  logic      [         N-1:0][  PEND_W-1:0] wpend_cnt_nxt;
  logic                                     err_pop;

  logic                                     wbq_head_valid;
  logic      [        LA-1:0]               wbq_head_addr;
  logic      [      NSUB-1:0][     DPW-1:0] wbq_head_data;
  logic      [      NSUB-1:0]               wbq_head_mask;
  logic                                     wbq_head_ue;
  logic                                     wbq_head_stale;
  logic                                     wbq_full;
  logic                                     wbq_pop;
  logic                                     wbq_push;
  logic      [      NSUB-1:0][     DPW-1:0] wbq_push_data;
  logic                                     wbq_q_live;
  logic                                     wbq_q_ue_live;
  logic                                     wbq_q_ue;
  logic                                     wb_go;
  logic                                     pop_written;
  logic                                     pop_stale_ue;

  logic      [      NSUB-1:0][     DPW-1:0] enc_in;
  logic      [      NSUB-1:0][ SUB_CHK-1:0] enc_chk;
  logic      [      NSUB-1:0][     CWB-1:0] bank_cw;

  logic      [      NSUB-1:0]               ram_en;
  logic      [      NSUB-1:0]               ram_we;
  logic      [        LA-1:0]               ram_addr;
  logic      [      NSUB-1:0][     CWB-1:0] ram_wdata;
  logic      [      NSUB-1:0][     CWB-1:0] ram_rdata;

  rd_stage_t                                p1_r;
  rd_stage_t                                p1_nxt;
  rd_stage_t                                p2_r;
  rd_stage_t                                p2_nxt;
  rd_stage_t                                p3_r;
  rd_stage_t                                p3_nxt;
  logic      [      NSUB-1:0][     CWB-1:0] rd_r;

  logic      [      NSUB-1:0][     DPW-1:0] dec_data;
  logic      [      NSUB-1:0][ SUB_CHK-1:0] dec_syn;
  logic      [      NSUB-1:0]               dec_ce;
  logic      [      NSUB-1:0]               dec_ue;
  logic      [      NSUB-1:0][SUB_BITS-1:0] ret_data_r;
  logic      [      NSUB-1:0]               ret_poison_r;
  logic      [      NSUB-1:0]               ce_r;
  logic      [      NSUB-1:0]               ue_r;
  logic      [      NSUB-1:0][ SUB_CHK-1:0] syn_r;

  logic                                     p3_stale_now;
  logic                                     p3_dup_now;
  logic      [      NSUB-1:0]               p3_ce_sub;
  logic      [      NSUB-1:0]               p3_ue_sub;
  logic                                     p3_ce_any;
  logic                                     p3_ue_any;
  logic                                     err_push;
  logic                                     err_push_ready;
  logic      [     ERR_W-1:0]               err_push_data;
  logic      [     ERR_W-1:0]               err_pop_data;
  logic      [   SUB_CHK-1:0]               err_syn;
  logic      [           7:0]               err_sub;

  // ------------------------------------------------------------ availability
  assign bank_avail = (rmw_cnt_r == '0);
  assign rmw_wr = (rmw_cnt_r == RMW_WR);
  // Error-queue room for a read granted now: its report is pushed in t+3, after the reads
  // already in p1..p3, and the queue may not have popped any entry by then.
  assign errq_used  = errq_cnt + ERRQ_CNT_W'(p1_r.valid) + ERRQ_CNT_W'(p2_r.valid)
                      + ERRQ_CNT_W'(p3_r.valid);
  assign rd_room = (errq_used < ERRQ_CNT_W'(ERRQ_DEPTH));
  assign o_rd_room = rd_room;
  // Without room only a request known to read nothing is eligible. i_req_nord comes from
  // registers (the request waited in the previous cycle as a write with no partial
  // sub-word and is unchanged since), so no path runs from the write flag or strobes to
  // the grant; a request in its first cycle counts as reading.
  assign elig = i_req & {N{bank_avail}} & ({N{rd_room}} | i_req_nord);
  // A full queue takes a cycle from requesters that are not promoted.
  assign wb_force = wbq_full && !wbq_head_stale;

  // ------------------------------------------------------------ arbiter
  ri_spm_arb u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (elig),
      .i_promoted (i_promoted),
      .i_wb_force (wb_force),
      .o_grant    (o_grant),
      .o_grant_idx(gnt_idx)
  );

  assign gnt_any = (o_grant != '0);

  // AND-OR selection of the granted request (the grant is one-hot).
  always_comb begin
    gnt_we   = 1'b0;
    gnt_addr = '0;
    gnt_cw   = '0;
    gnt_strb = '0;
    for (int unsigned k = 0; k < N; k++) begin
      gnt_we   = gnt_we | (o_grant[k] & i_req_we[k]);
      gnt_addr = gnt_addr | (i_req_addr[k] & {LA{o_grant[k]}});
      gnt_cw   = gnt_cw | (i_req_cw[k] & {(NSUB * CWB) {o_grant[k]}});
      gnt_strb = gnt_strb | (i_req_wstrb[k] & {NBY{o_grant[k]}});
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NSUB; s++) begin
      sub_any[s]  = |gnt_strb[s*SBY+:SBY];
      sub_full[s] = &gnt_strb[s*SBY+:SBY];
    end
  end

  assign gnt_rd     = gnt_any && !gnt_we;
  assign gnt_wr_sub = sub_any & {NSUB{gnt_any && gnt_we}};
  assign gnt_part   = gnt_wr_sub & ~sub_full;
  assign gnt_rmw    = (gnt_part != '0);
  assign o_wr_grant = (gnt_wr_sub != '0);
  assign mark_wr    = o_wr_grant;
  // First written sub-word receives the injection.
  assign inj_sub    = (gnt_wr_sub & (~gnt_wr_sub + 1'b1)) & {NSUB{i_inj_apply}};

  // ------------------------------------------------------------ read-modify-write
  always_comb begin
    rmw_cnt_nxt = rmw_cnt_r;
    if (gnt_rmw) begin
      rmw_cnt_nxt = RMW_START;
    end else if (rmw_cnt_r != '0) begin
      rmw_cnt_nxt = rmw_cnt_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_cnt_r <= '0;
    end else begin
      rmw_cnt_r <= rmw_cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gnt_rmw) begin
      rmw_addr_r <= gnt_addr;
      rmw_part_r <= gnt_part;
      rmw_inj_r  <= inj_sub & gnt_part;
      rmw_strb_r <= gnt_strb;
      rmw_port_r <= gnt_idx;
      for (int unsigned s = 0; s < NSUB; s++) begin
        rmw_data_r[s] <= gnt_cw[s][DPW-1:0];
      end
    end
  end

  // Merge in t+3: written bytes from the request, the rest from the corrected read.
  // Poison of a partly written sub-word: old poison (or uncorrectable) OR new poison.
  always_comb begin
    for (int unsigned s = 0; s < NSUB; s++) begin
      for (int unsigned b = 0; b < SBY; b++) begin
        merged[s][b*8+:8] = rmw_strb_r[s*SBY+b] ? rmw_data_r[s][b*8+:8] : ret_data_r[s][b*8+:8];
      end
      merged[s][POISON_BIT] = ret_poison_r[s] | rmw_data_r[s][POISON_BIT];
    end
  end

  // ------------------------------------------------------------ bank encoder
  // Shared by the read-modify-write write (t+3) and the write-back (never both).
  always_comb begin
    for (int unsigned s = 0; s < NSUB; s++) begin
      enc_in[s] = rmw_wr ? merged[s] : wbq_head_data[s];
    end
  end

  for (genvar s = 0; s < NSUB; s++) begin : g_enc
    ri_secded_enc #(
        .DW(DPW)
    ) u_enc (
        .i_data (enc_in[s]),
        .o_check(enc_chk[s])
    );
    assign bank_cw[s] = {enc_chk[s], enc_in[s]};
  end

  // ------------------------------------------------------------ RAM access
  assign wb_go = wbq_head_valid && !wbq_head_stale && !rmw_wr && !gnt_any;

  always_comb begin
    ram_addr = gnt_addr;
    if (rmw_wr) begin
      ram_addr = rmw_addr_r;
    end else if (!gnt_any) begin
      ram_addr = wbq_head_addr;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NSUB; s++) begin
      if (rmw_wr) begin
        ram_en[s]    = rmw_part_r[s];
        ram_we[s]    = 1'b1;
        ram_wdata[s] = bank_cw[s] ^ (rmw_inj_r[s] ? i_inj_mask : '0);
      end else if (gnt_any) begin
        // Read: every sub-word. Write: full sub-words written, partial ones read.
        ram_en[s]    = gnt_rd || gnt_wr_sub[s];
        ram_we[s]    = !gnt_rd && sub_full[s];
        ram_wdata[s] = gnt_cw[s] ^ (inj_sub[s] ? i_inj_mask : '0);
      end else begin
        ram_en[s]    = wb_go && wbq_head_mask[s];
        ram_we[s]    = 1'b1;
        ram_wdata[s] = bank_cw[s];
      end
    end
  end

  for (genvar s = 0; s < NSUB; s++) begin : g_ram
    ri_ram_1p #(
        .WIDTH(CWB),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[s]),
        .i_we   (ram_we[s]),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata[s]),
        .o_rdata(ram_rdata[s])
    );
  end

  // ------------------------------------------------------------ read pipeline control
  // Write-back queue pops: a written pop rewrote the word after every read still in
  // p1/p2, so their error is handled; a stale uncorrectable pop covers only reads that
  // are stale too (read before the same newer write).
  assign wbq_pop      = wbq_head_valid && (wbq_head_stale || wb_go);
  assign pop_written  = wb_go;
  assign pop_stale_ue = wbq_head_valid && wbq_head_stale && wbq_head_ue;

  always_comb begin
    p1_nxt       = '0;
    p1_nxt.valid = gnt_rd || gnt_rmw;
    p1_nxt.addr  = gnt_addr;
    p1_nxt.port  = gnt_idx;
    if (gnt_rmw) begin
      p1_nxt.kind = RD_RMW;
      p1_nxt.mask = gnt_part;
    end else begin
      p1_nxt.kind = (gnt_idx == IDX_W'(SPM_P_SCRUB)) ? RD_SCRUB : RD_PORT;
      p1_nxt.mask = '1;
    end
  end

  // Stale and dup marks as a read moves from one stage to the next.
  function automatic rd_stage_t advance(
      input rd_stage_t st, input logic wr,  // requester write granted this cycle
      input logic [LA-1:0] wr_addr, input logic pop_wr,  // write-back written this cycle
      input logic pop_ue,  // stale uncorrectable entry dropped this cycle
      input logic [LA-1:0] pop_addr);
    rd_stage_t r;
    logic      stale_now;
    r         = st;
    stale_now = st.stale || (wr && wr_addr == st.addr);
    r.stale   = stale_now;
    if (pop_addr == st.addr) begin
      r.dup = st.dup || pop_wr || (pop_ue && stale_now);
    end
    return r;
  endfunction

  assign p2_nxt = advance(p1_r, mark_wr, gnt_addr, pop_written, pop_stale_ue, wbq_head_addr);
  assign p3_nxt = advance(p2_r, mark_wr, gnt_addr, pop_written, pop_stale_ue, wbq_head_addr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r <= '0;
      p2_r <= '0;
      p3_r <= '0;
    end else begin
      p1_r <= p1_nxt;
      p2_r <= p2_nxt;
      p3_r <= p3_nxt;
    end
  end

  // ------------------------------------------------------------ RAM output register
  always_ff @(posedge i_clk) begin
    if (p1_r.valid) begin
      rd_r <= ram_rdata;
    end
  end

  // ------------------------------------------------------------ decode and return
  for (genvar s = 0; s < NSUB; s++) begin : g_dec
    ri_secded_dec #(
        .DW(DPW)
    ) u_dec (
        .i_data    (rd_r[s][DPW-1:0]),
        .i_check   (rd_r[s][CWB-1:DPW]),
        .o_data    (dec_data[s]),
        .o_syndrome(dec_syn[s]),
        .o_ce      (dec_ce[s]),
        .o_ue      (dec_ue[s])
    );
  end

  always_ff @(posedge i_clk) begin
    if (p2_r.valid) begin
      for (int unsigned s = 0; s < NSUB; s++) begin
        ret_data_r[s]   <= dec_data[s][SUB_BITS-1:0];
        ret_poison_r[s] <= dec_data[s][POISON_BIT] | dec_ue[s];
        ce_r[s]         <= dec_ce[s];
        ue_r[s]         <= dec_ue[s];
        syn_r[s]        <= dec_syn[s];
      end
    end
  end

  assign o_ret_data   = ret_data_r;
  assign o_ret_poison = ret_poison_r;

  // ------------------------------------------------------------ correction outcome (t+3)
  // Sub-words not read (untouched by a read-modify-write) hold stale RAM output.
  assign p3_ce_sub    = ce_r & p3_r.mask;
  assign p3_ue_sub    = ue_r & p3_r.mask;
  assign p3_ce_any    = (p3_ce_sub != '0);
  assign p3_ue_any    = (p3_ue_sub != '0);
  assign p3_stale_now = p3_r.stale || (mark_wr && gnt_addr == p3_r.addr);
  assign p3_dup_now   = p3_r.dup || wbq_q_ue_live || (wbq_q_ue && p3_stale_now);

  assign o_ce         = p3_r.valid && p3_ce_any;

  // Write-back entry per sub-word: {poison, corrected data}; an uncorrectable sub-word
  // carries poison set so its rewrite is a clean poisoned codeword.
  always_comb begin
    for (int unsigned s = 0; s < NSUB; s++) begin
      wbq_push_data[s] = {ret_poison_r[s], ret_data_r[s]};
    end
  end

  assign wbq_push = p3_r.valid && (p3_r.kind != RD_RMW) && (p3_ce_any || p3_ue_any)
                    && !p3_stale_now && !p3_r.dup && !wbq_q_live
                    && (!wbq_full || wbq_pop);

  ri_spm_wbq #(
      .LA   (LA),
      .NSUB (NSUB),
      .DPW  (DPW),
      .DEPTH(WBQ_DEPTH)
  ) u_wbq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (wbq_push),
      .i_push_addr (p3_r.addr),
      .i_push_data (wbq_push_data),
      .i_push_mask (p3_ce_sub | p3_ue_sub),
      .i_push_ue   (p3_ue_any),
      .o_head_valid(wbq_head_valid),
      .o_head_addr (wbq_head_addr),
      .o_head_data (wbq_head_data),
      .o_head_mask (wbq_head_mask),
      .o_head_ue   (wbq_head_ue),
      .o_head_stale(wbq_head_stale),
      .i_pop       (wbq_pop),
      .o_full      (wbq_full),
      .i_wr_mark   (mark_wr),
      .i_wr_addr   (gnt_addr),
      .i_q_addr    (p3_r.addr),
      .o_q_live    (wbq_q_live),
      .o_q_ue_live (wbq_q_ue_live),
      .o_q_ue      (wbq_q_ue)
  );


  // ------------------------------------------------------------ error reports
  always_comb begin
    err_syn = '0;
    err_sub = '0;
    for (int s = NSUB - 1; s >= 0; s--) begin
      if (p3_ue_sub[s]) begin
        err_syn = syn_r[s];
        err_sub = 8'(s);
      end
    end
  end

  assign err_push = p3_r.valid && p3_ue_any && !p3_dup_now;
  // Every report carries the requester of its read (SPM_P_SCRUB for the scrubber); a
  // read-modify-write's report also carries the write flag.
  assign err_push_data = {
    (p3_r.kind == RD_SCRUB), p3_r.addr, err_syn, err_sub, (p3_r.kind == RD_RMW), p3_r.port
  };

  ri_fifo #(
      .WIDTH (ERR_W),
      .DEPTH (ERRQ_DEPTH),
      .PARITY(1'b0)
  ) u_errq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(err_push),
      .o_push_ready(err_push_ready),
      .i_push_data (err_push_data),
      .o_pop_valid (o_err_valid),
      .i_pop_ready (i_err_ready),
      .o_pop_data  (err_pop_data),
      .o_count     (errq_cnt),
      /* verilator lint_off PINCONNECTEMPTY */
      // PARITY is off, so there is no parity error to observe.
      .o_parity_err()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {o_err_scrub, o_err_addr, o_err_syndrome, o_err_sub, o_err_wr, o_err_port} = err_pop_data;

  // ------------------------------------------------------------ write reports pending
  // Per requester, the write reports held in the error queue: counted in at the push (the
  // queue always takes it, see o_rd_room), out at the pop. The read-modify-write in
  // flight (t+1..t+3) is pending from rmw_cnt_r.
  assign err_pop = o_err_valid && i_err_ready;

  always_comb begin
    for (int unsigned k = 0; k < N; k++) begin
      wpend_cnt_nxt[k] = wpend_cnt_r[k];
      if (err_push && p3_r.kind == RD_RMW && p3_r.port == IDX_W'(k)) begin
        wpend_cnt_nxt[k] = wpend_cnt_nxt[k] + 1'b1;
      end
      if (err_pop && o_err_wr && o_err_port == IDX_W'(k)) begin
        wpend_cnt_nxt[k] = wpend_cnt_nxt[k] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wpend_cnt_r <= '0;
    end else begin
      wpend_cnt_r <= wpend_cnt_nxt;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < N; k++) begin
      o_wr_pend[k] = (wpend_cnt_r[k] != '0) || (!bank_avail && rmw_port_r == IDX_W'(k));
    end
  end

  // ------------------------------------------------------------ parameter checks
  if (LA != $clog2(DEPTH)) begin : g_depth_check
    $error("ri_spm_bank: bank-local address width does not match the bank depth");
  end
  if (SUB_BITS % 8 != 0 || NSUB < 1 || NSUB > 255) begin : g_sub_check
    $error("ri_spm_bank: sub-word layout unsupported");
  end
  if (SPM_RD_LAT != 3) begin : g_lat_check
    $error("ri_spm_bank: the read pipeline implements SPM_RD_LAT = 3");
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("ri_spm_bank: more than one grant in a cycle");
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("ri_spm_bank: grant without request");
  a_rmw_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bank_avail |-> o_grant == '0)
  else $error("ri_spm_bank: grant during a read-modify-write");
  a_rmw_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gnt_rmw |-> ##3 (rmw_wr && p3_r.valid && p3_r.kind == RD_RMW))
  else $error("ri_spm_bank: read-modify-write write not aligned with its read");
  a_wb_not_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_go |-> !wbq_head_stale && !mark_wr)
  else $error("ri_spm_bank: stale write-back written");
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wb_go || rmw_wr) |-> !gnt_any)
  else $error("ri_spm_bank: two accesses to the RAMs in one cycle");
  a_rmw_no_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_r.valid && p3_r.kind == RD_RMW |-> !wbq_push)
  else $error("ri_spm_bank: read-modify-write pushed a write-back");
  a_inj_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inj_apply |-> o_wr_grant)
  else $error("ri_spm_bank: injection without a granted write");
  a_err_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid |-> !$isunknown(
      {o_err_addr, o_err_syndrome, o_err_sub}
  ))
  else $error("ri_spm_bank: unknown error report");
  for (genvar k = 0; k < N; k++) begin : g_wpend_sva
    a_wpend_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wpend_cnt_r[k]) <= ERRQ_DEPTH)
    else $error("ri_spm_bank: write-report count of requester %0d out of range", k);
  end
  a_wpend_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_pop && o_err_wr |-> wpend_cnt_r[o_err_port] != '0)
  else $error("ri_spm_bank: write report popped that was not counted");
  a_rmw_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_rmw |=> o_wr_pend[$past(gnt_idx)])
  else $error("ri_spm_bank: read-modify-write not pending after its grant");
  // No report is lost: the reads in flight and the queued reports never exceed the depth.
  a_errq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_push |-> err_push_ready)
  else $error("ri_spm_bank: error report pushed into a full queue");
  a_errq_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(errq_used) <= ERRQ_DEPTH)
  else $error("ri_spm_bank: reads in flight and queued reports exceed the error queue");
  a_errq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rd_room |-> (o_grant & ~i_req_nord) == '0)
  else $error("ri_spm_bank: request granted without error-queue room or known to read nothing");
  a_rmw_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_r.valid && p3_r.kind == RD_RMW |-> p3_r.port == rmw_port_r)
  else $error("ri_spm_bank: read-modify-write read half lost its requester");
  a_req_rd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gnt_any && i_req_nord[gnt_idx] |-> !gnt_rd && !gnt_rmw)
  else $error("ri_spm_bank: request taken as reading nothing reads the RAM");
  c_errq_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) 32'(errq_cnt) == ERRQ_DEPTH);
  c_nord_grant :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !rd_room && (o_grant & i_req_nord) != '0);
`endif

endmodule
