// ri_dma_axi_wr: write half of the AXI4 manager. Round-robin AW arbitration between the
// completion-record client and the DMA store channel, each below its per-ID and the
// total outstanding-write limit. Every AW grant pushes {source, LEN} into a W-order FIFO;
// W beats are taken strictly in that order from the owning source, WLAST generated from
// LEN. AW and W leave from output registers (valid held until ready). B is routed by BID:
// store responses are always accepted, completion responses wait in a one-entry buffer
// (BREADY low while it is full).
// Parity (internal FIFO ID 28): each W-order entry carries one even-parity bit, checked
// while it is at the head. A failing head is never popped, so no further W beat is taken
// from either source (its source and LEN are not trusted); o_wo_par_err pulses once. R
// and B handling does not depend on it. i_wo_flip inverts the parity of the next push.
// Parity (ID 32): the completion B buffer stores one even-parity bit over BRESP (inverted
// by i_cplb_flip); a failing entry reaches the client as SLVERR, o_cplb_par_err pulsing at
// its handshake.
// Latency: request to AWVALID one cycle; W beat to WVALID one cycle; B to client one.
module ri_dma_axi_wr
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter  cfg_t        CFG  = CFG_VISION,
    localparam int unsigned WB   = CFG.WORD_BITS,
    localparam int unsigned NBY  = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned NWR  = 2,                          // write clients
    localparam int unsigned CNTW = $clog2(CFG.AXI_MAX_WR + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // completion record client
    input  logic                          i_cpl_aw_valid,
    output logic                          o_cpl_aw_ready,
    input  logic [  AXI_AW-1:0]           i_cpl_aw_addr,
    input  logic [AXI_LENW-1:0]           i_cpl_aw_len,
    input  logic                          i_cpl_w_valid,
    output logic                          o_cpl_w_ready,
    input  logic [      WB-1:0]           i_cpl_w_data,
    input  logic [     NBY-1:0]           i_cpl_w_strb,
    input  logic                          i_cpl_w_last,
    output logic                          o_cpl_b_valid,
    input  logic                          i_cpl_b_ready,
    output logic [         1:0]           o_cpl_b_resp,
    // store channel
    input  logic                          i_st_aw_valid,
    output logic                          o_st_aw_ready,
    input  logic [  AXI_AW-1:0]           i_st_aw_addr,
    input  logic [   BLENW-1:0]           i_st_aw_len,
    input  logic                          i_st_w_valid,
    output logic                          o_st_w_ready,
    input  logic [      WB-1:0]           i_st_w_data,
    input  logic [     NBY-1:0]           i_st_w_strb,
    input  logic [    NSUB-1:0]           i_st_w_poison,
    output logic                          o_st_b_valid,
    output logic [         1:0]           o_st_b_resp,
    // outstanding writes per client (completion, store) and their events
    output logic [     NWR-1:0][CNTW-1:0] o_wr_cnt,
    output logic [     NWR-1:0]           o_wr_issue,
    output logic [     NWR-1:0]           o_wr_done,
    // W-order FIFO parity (no injection when left unconnected): push, error (one pulse)
    input  logic                          i_wo_flip = 1'b0,
    output logic                          o_wo_push,
    output logic                          o_wo_par_err,
    // completion B buffer parity: flip of the next write, write strobe, error (pulse)
    input  logic                          i_cplb_flip = 1'b0,
    output logic                          o_cplb_push,
    output logic                          o_cplb_par_err,
    // AXI AW, W and B
    output logic                          o_axi_awvalid,
    input  logic                          i_axi_awready,
    output logic [ AXI_IDW-1:0]           o_axi_awid,
    output logic [  AXI_AW-1:0]           o_axi_awaddr,
    output logic [AXI_LENW-1:0]           o_axi_awlen,
    output logic [         2:0]           o_axi_awsize,
    output logic [         1:0]           o_axi_awburst,
    output logic [         3:0]           o_axi_awcache,
    output logic [         2:0]           o_axi_awprot,
    output logic                          o_axi_wvalid,
    input  logic                          i_axi_wready,
    output logic [      WB-1:0]           o_axi_wdata,
    output logic [     NBY-1:0]           o_axi_wstrb,
    output logic                          o_axi_wlast,
    output logic [    NSUB-1:0]           o_axi_wpoison,
    input  logic                          i_axi_bvalid,
    output logic                          o_axi_bready,
    input  logic [ AXI_IDW-1:0]           i_axi_bid,
    input  logic [         1:0]           i_axi_bresp
);

  localparam int unsigned WI_CPL = 0;
  localparam int unsigned WI_ST = 1;
  localparam int unsigned WOD = CFG.AXI_MAX_WR;  // W-order FIFO entries
  localparam int unsigned WOW = 1 + AXI_LENW;  // {source, LEN}
  localparam int unsigned WOEW = WOW + 1;  // stored: {parity, source, LEN}
  localparam logic [AXI_IDW-1:0] WR_ID[NWR] = '{AXI_ID_CPL, AXI_ID_STORE};
  localparam logic [2:0] AXSIZE_BEAT = 3'($clog2(NBY));
  localparam logic [3:0] AXCACHE = 4'b0011;
  localparam logic [2:0] AXPROT = 3'b000;

  // ---------------------------------------------------------------- AW arbitration
  logic [     NWR-1:0]           req;
  logic [     NWR-1:0]           elig;
  logic [     NWR-1:0]           grant;
  logic [         0:0]           grant_idx;
  logic [     NWR-1:0][CNTW-1:0] cnt_r;
  logic [    CNTW-1:0]           total_r;
  logic                          aw_load;
  logic                          aw_fire;
  logic                          aw_valid_r;
  logic [ AXI_IDW-1:0]           aw_id_r;
  logic [  AXI_AW-1:0]           aw_addr_r;
  logic [AXI_LENW-1:0]           aw_len_r;
  logic [  AXI_AW-1:0]           grant_addr;
  logic [AXI_LENW-1:0]           grant_len;
  logic                          wo_push_ready;

  assign req = {i_st_aw_valid, i_cpl_aw_valid};

  always_comb begin
    for (int i = 0; i < NWR; i++) begin
      elig[i] = req[i] && (total_r < CNTW'(CFG.AXI_MAX_WR))
                && (cnt_r[i] < CNTW'(CFG.AXI_MAX_WR)) && wo_push_ready;
    end
  end

  assign aw_load = !aw_valid_r || i_axi_awready;
  assign aw_fire = aw_load && (|elig);

  ri_rr_arb #(
      .N(NWR)
  ) u_aw_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (elig),
      .i_advance  (aw_fire),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  assign grant_addr     = grant[WI_ST] ? i_st_aw_addr : i_cpl_aw_addr;
  assign grant_len      = grant[WI_ST] ? AXI_LENW'(i_st_aw_len) : i_cpl_aw_len;

  assign o_cpl_aw_ready = aw_fire && grant[WI_CPL];
  assign o_st_aw_ready  = aw_fire && grant[WI_ST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_load) begin
      aw_valid_r <= aw_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_id_r   <= grant[WI_ST] ? WR_ID[WI_ST] : WR_ID[WI_CPL];
      aw_addr_r <= grant_addr;
      aw_len_r  <= grant_len;
    end
  end

  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_awid    = aw_id_r;
  assign o_axi_awaddr  = aw_addr_r;
  assign o_axi_awlen   = aw_len_r;
  assign o_axi_awsize  = AXSIZE_BEAT;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = AXCACHE;
  assign o_axi_awprot  = AXPROT;

  // ---------------------------------------------------------------- W ordering
  logic                       wo_valid;
  logic                       wo_pop;
  logic [           WOEW-1:0] wo_word;
  logic [            WOW-1:0] wo_head;
  logic                       wo_bad;  // the head entry fails its parity
  logic                       wo_ok;  // a trusted head entry
  logic                       wo_rep_r;  // the failing head was reported
  logic [$clog2(WOD + 1)-1:0] wo_count;
  logic                       wo_perr;
  logic                       wo_src_st;  // head burst belongs to the store channel
  logic [       AXI_LENW-1:0] wo_len;
  logic [       AXI_LENW-1:0] w_beat_r;  // beats of the head burst already sent
  logic                       w_load;
  logic                       w_take;  // a beat moves into the W register
  logic                       w_src_valid;
  logic                       w_last;
  logic                       w_valid_r;
  logic [             WB-1:0] w_data_r;
  logic [            NBY-1:0] w_strb_r;
  logic                       w_last_r;
  logic [           NSUB-1:0] w_poison_r;

  ri_fifo #(
      .WIDTH (WOEW),
      .DEPTH (WOD),
      .PARITY(0)
  ) u_worder (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(aw_fire),
      .o_push_ready(wo_push_ready),
      .i_push_data ({(^{grant[WI_ST], grant_len}) ^ i_wo_flip, grant[WI_ST], grant_len}),
      .o_pop_valid (wo_valid),
      .i_pop_ready (wo_pop),
      .o_pop_data  (wo_word),
      .o_count     (wo_count),
      .o_parity_err(wo_perr)
  );

  // The head is checked before its first W beat is taken; a failing head stops W for
  // good (fatal class: only a reset recovers).
  assign wo_head       = wo_word[WOW-1:0];
  assign wo_bad        = wo_valid && (^wo_word);
  assign wo_ok         = wo_valid && !(^wo_word);
  assign wo_src_st     = wo_head[WOW-1];
  assign wo_len        = wo_head[AXI_LENW-1:0];
  assign w_load        = !w_valid_r || i_axi_wready;
  assign w_src_valid   = wo_src_st ? i_st_w_valid : i_cpl_w_valid;
  assign w_take        = w_load && wo_ok && w_src_valid;
  assign w_last        = (w_beat_r == wo_len);
  assign wo_pop        = w_take && w_last;

  assign o_st_w_ready  = w_load && wo_ok && wo_src_st;
  assign o_cpl_w_ready = w_load && wo_ok && !wo_src_st;
  assign o_wo_push     = aw_fire;
  assign o_wo_par_err  = wo_bad && !wo_rep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wo_rep_r <= 1'b0;
    end else if (wo_bad) begin
      wo_rep_r <= 1'b1;
    end
  end

  logic                w_valid_nxt;
  logic [AXI_LENW-1:0] w_beat_nxt;

  always_comb begin
    w_valid_nxt = w_load ? w_take : w_valid_r;
    w_beat_nxt  = w_beat_r;
    if (w_take) begin
      w_beat_nxt = w_last ? '0 : w_beat_r + AXI_LENW'(1);
    end
  end

  // WLAST is reset with WVALID: a control output of the port is known from reset on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_beat_r  <= '0;
      w_last_r  <= 1'b0;
    end else begin
      w_valid_r <= w_valid_nxt;
      w_beat_r  <= w_beat_nxt;
      if (w_take) begin
        w_last_r <= w_last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_take) begin
      w_data_r   <= wo_src_st ? i_st_w_data : i_cpl_w_data;
      w_strb_r   <= wo_src_st ? i_st_w_strb : i_cpl_w_strb;
      w_poison_r <= wo_src_st ? i_st_w_poison : '0;
    end
  end

  assign o_axi_wvalid  = w_valid_r;
  assign o_axi_wdata   = w_data_r;
  assign o_axi_wstrb   = w_strb_r;
  assign o_axi_wlast   = w_last_r;
  assign o_axi_wpoison = w_poison_r;

  // ---------------------------------------------------------------- B routing, counters
  logic           b_fire;
  logic [NWR-1:0] b_done;
  logic [NWR-1:0] issue;
  logic           cplb_valid_r;
  logic [    1:0] cplb_resp_r;
  logic           cplb_par_r;  // even parity over cplb_resp_r
  logic           cplb_bad;  // the buffered response fails its parity
  logic           stb_valid_r;
  logic [    1:0] stb_resp_r;

  assign o_axi_bready = !cplb_valid_r;
  assign b_fire       = i_axi_bvalid && o_axi_bready;
  assign issue        = aw_fire ? grant : '0;

  always_comb begin
    for (int i = 0; i < NWR; i++) begin
      b_done[i] = b_fire && (i_axi_bid == WR_ID[i]);
    end
  end

  logic [ NWR-1:0][CNTW-1:0] cnt_nxt;
  logic [CNTW-1:0]           total_nxt;
  logic                      cplb_valid_nxt;

  // At most one B per cycle.
  always_comb begin
    for (int i = 0; i < NWR; i++) begin
      cnt_nxt[i] = cnt_r[i] + CNTW'(issue[i]) - CNTW'(b_done[i]);
    end
    total_nxt      = total_r + CNTW'(aw_fire) - CNTW'(|b_done);
    cplb_valid_nxt = b_done[WI_CPL] || (cplb_valid_r && !i_cpl_b_ready);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r        <= '0;
      total_r      <= '0;
      cplb_valid_r <= 1'b0;
      stb_valid_r  <= 1'b0;
    end else begin
      cnt_r        <= cnt_nxt;
      total_r      <= total_nxt;
      cplb_valid_r <= cplb_valid_nxt;
      stb_valid_r  <= b_done[WI_ST];
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_fire) begin
      stb_resp_r <= i_axi_bresp;
    end
    if (b_done[WI_CPL]) begin
      cplb_resp_r <= i_axi_bresp;
      cplb_par_r  <= (^i_axi_bresp) ^ i_cplb_flip;
    end
  end

  // An untrusted response is given to the client as SLVERR (control state, fatal).
  assign cplb_bad       = cplb_par_r ^ (^cplb_resp_r);
  assign o_cpl_b_valid  = cplb_valid_r;
  assign o_cpl_b_resp   = cplb_bad ? AXI_RESP_SLVERR : cplb_resp_r;
  assign o_cplb_push    = b_done[WI_CPL];
  assign o_cplb_par_err = cplb_valid_r && i_cpl_b_ready && cplb_bad;
  assign o_st_b_valid   = stb_valid_r;
  assign o_st_b_resp    = stb_resp_r;
  assign o_wr_cnt       = cnt_r;
  assign o_wr_issue     = issue;
  assign o_wr_done      = b_done;

  logic unused_ok;
  assign unused_ok = &{1'b0, grant_idx, wo_count, wo_perr};

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid
      && $stable(
      {o_axi_awid, o_axi_awaddr, o_axi_awlen}
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid
      && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast, o_axi_wpoison}
  ));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> $onehot(
      grant
  ) && ((grant & elig) == grant));
  a_total_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total_r <= CNTW'(CFG.AXI_MAX_WR));
  a_total_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(total_r) == 32'(cnt_r[0]) + 32'(cnt_r[1]));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_bvalid |-> (i_axi_bid == AXI_ID_CPL && cnt_r[WI_CPL] != '0)
                     || (i_axi_bid == AXI_ID_STORE && cnt_r[WI_ST] != '0));
  // The completion client's WLAST agrees with the LEN of its AW.
  a_cpl_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_take && !wo_src_st |-> (i_cpl_w_last == w_last));
  a_cpl_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_aw_valid |-> i_cpl_aw_len < AXI_LENW'(MAX_BURST));
  a_cpl_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_aw_valid && !o_cpl_aw_ready |=> i_cpl_aw_valid
      && $stable(
      {i_cpl_aw_addr, i_cpl_aw_len}
  ));
  a_wo_bad_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wo_bad |=> wo_bad && !w_take);
  a_aw_no_page_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid |-> (13'(o_axi_awaddr[11:0])
                       + (13'(o_axi_awlen) + 13'd1) * 13'(NBY)) <= 13'(4096));
`endif

endmodule
