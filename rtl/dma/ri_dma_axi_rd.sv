// ri_dma_axi_rd: read half of the AXI4 manager. Round-robin AR arbitration among the
// descriptor fetch client and the two DMA load channels; a request is eligible only
// below its per-ID and the total outstanding limit, and (fetch) when the fetch return
// buffer has room reserved for the whole burst. AR leaves from an output register
// (valid held until ARREADY). RREADY is always high: every read has its space reserved
// before its AR, so R never stalls. R beats are captured in a register (where the read
// data injection applies), then routed by RID: fetch beats to the fetch buffer (returned
// in order, ID order suffices), load beats to the reorder buffer.
// Latency: request to ARVALID one cycle; R handshake to load/fetch output one cycle.
module ri_dma_axi_rd
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter  cfg_t        CFG  = CFG_VISION,
    localparam int unsigned WB   = CFG.WORD_BITS,
    localparam int unsigned NBY  = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned NRD  = 3,                          // read clients
    localparam int unsigned CNTW = $clog2(CFG.AXI_MAX_RD + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  csr_t                            i_csr,
    // descriptor fetch client
    input  logic                            i_fetch_ar_valid,
    output logic                            o_fetch_ar_ready,
    input  logic [  AXI_AW-1:0]             i_fetch_ar_addr,
    input  logic [AXI_LENW-1:0]             i_fetch_ar_len,
    output logic                            o_fetch_r_valid,
    input  logic                            i_fetch_r_ready,
    output logic [      WB-1:0]             o_fetch_r_data,
    output logic [    NSUB-1:0]             o_fetch_r_poison,
    output logic [         1:0]             o_fetch_r_resp,
    output logic                            o_fetch_r_last,
    // load channels
    input  logic [         1:0]             i_ld_ar_valid,
    output logic [         1:0]             o_ld_ar_ready,
    input  logic [         1:0][AXI_AW-1:0] i_ld_ar_addr,
    input  logic [         1:0][ BLENW-1:0] i_ld_ar_len,
    output logic                            o_ld_r_valid,
    output logic                            o_ld_r_ch,
    output logic [      WB-1:0]             o_ld_r_data,
    output logic [    NSUB-1:0]             o_ld_r_poison,
    output logic [         1:0]             o_ld_r_resp,
    output logic                            o_ld_r_last,
    // outstanding reads per client (fetch, load 0, load 1) and their events
    output logic [     NRD-1:0][  CNTW-1:0] o_rd_cnt,
    output logic [     NRD-1:0]             o_rd_issue,
    output logic [     NRD-1:0]             o_rd_done,
    output logic                            o_inj_done,
    // fetch return buffer parity (FIFO ID 23): injection (no injection when left
    // unconnected), errors (pulses)
    input  logic                            i_fb_flip_data = 1'b0,
    input  logic                            i_fb_flip_ctrl = 1'b0,
    output logic                            o_fb_push,
    output logic                            o_fb_par_data_err,
    output logic                            o_fb_par_ctrl_err,
    // AXI AR and R
    output logic                            o_axi_arvalid,
    input  logic                            i_axi_arready,
    output logic [ AXI_IDW-1:0]             o_axi_arid,
    output logic [  AXI_AW-1:0]             o_axi_araddr,
    output logic [AXI_LENW-1:0]             o_axi_arlen,
    output logic [         2:0]             o_axi_arsize,
    output logic [         1:0]             o_axi_arburst,
    output logic [         3:0]             o_axi_arcache,
    output logic [         2:0]             o_axi_arprot,
    input  logic                            i_axi_rvalid,
    output logic                            o_axi_rready,
    input  logic [ AXI_IDW-1:0]             i_axi_rid,
    input  logic [      WB-1:0]             i_axi_rdata,
    input  logic [         1:0]             i_axi_rresp,
    input  logic                            i_axi_rlast,
    input  logic [    NSUB-1:0]             i_axi_rpoison
);

  localparam int unsigned RI_FETCH = 0;
  localparam int unsigned RI_LD0 = 1;
  localparam int unsigned RI_LD1 = 2;
  localparam int unsigned LIM_LD = CFG.AXI_MAX_RD / 2;
  localparam int unsigned LIM_FET = (CFG.AXI_MAX_RD / 2 > 0) ? CFG.AXI_MAX_RD / 2 : 1;
  localparam int unsigned FB = MAX_BURST;  // fetch buffer beats
  localparam int unsigned FBCW = $clog2(FB + 1);
  // {cpar, dpar, last, resp, poison, data}: data-field parity per lane over {poison, data},
  // control-field parity over {last, resp}
  localparam int unsigned FEW = 1 + NSUB + 1 + 2 + NSUB + WB;
  localparam logic [AXI_IDW-1:0] RD_ID[NRD] = '{AXI_ID_FETCH, AXI_ID_LOAD0, AXI_ID_LOAD1};
  localparam logic [2:0] AXSIZE_BEAT = 3'($clog2(NBY));
  localparam logic [3:0] AXCACHE = 4'b0011;  // bufferable, modifiable
  localparam logic [2:0] AXPROT = 3'b000;

  // ---------------------------------------------------------------- AR arbitration
  logic [     NRD-1:0]               req;
  logic [     NRD-1:0]               elig;
  logic [     NRD-1:0]               grant;
  logic [         1:0]               grant_idx;
  logic [     NRD-1:0][  AXI_AW-1:0] req_addr;
  logic [     NRD-1:0][AXI_LENW-1:0] req_len;
  logic [     NRD-1:0][    CNTW-1:0] cnt_r;
  logic [    CNTW-1:0]               total_r;
  logic [    FBCW-1:0]               fetch_credit_r;  // fetch buffer beats not yet reserved
  logic                              ar_load;  // AR register takes a new request
  logic                              ar_fire;  // a request is granted
  logic                              ar_valid_r;
  logic [ AXI_IDW-1:0]               ar_id_r;
  logic [  AXI_AW-1:0]               ar_addr_r;
  logic [AXI_LENW-1:0]               ar_len_r;
  logic [ AXI_IDW-1:0]               grant_id;
  logic [  AXI_AW-1:0]               grant_addr;
  logic [AXI_LENW-1:0]               grant_len;

  assign req      = {i_ld_ar_valid[1], i_ld_ar_valid[0], i_fetch_ar_valid};
  assign req_addr = {i_ld_ar_addr[1], i_ld_ar_addr[0], i_fetch_ar_addr};
  assign req_len  = {AXI_LENW'(i_ld_ar_len[1]), AXI_LENW'(i_ld_ar_len[0]), i_fetch_ar_len};

  always_comb begin
    for (int i = 0; i < NRD; i++) begin
      elig[i] = req[i] && (total_r < CNTW'(CFG.AXI_MAX_RD))
                && (cnt_r[i] < CNTW'((i == RI_FETCH) ? LIM_FET : LIM_LD));
    end
    // Fetch: the whole burst must fit in the unreserved part of the fetch buffer.
    elig[RI_FETCH] = elig[RI_FETCH]
                     && ((AXI_LENW + 1)'(i_fetch_ar_len) < (AXI_LENW + 1)'(fetch_credit_r));
  end

  assign ar_load = !ar_valid_r || i_axi_arready;
  assign ar_fire = ar_load && (|elig);

  ri_rr_arb #(
      .N(NRD)
  ) u_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (elig),
      .i_advance  (ar_fire),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  always_comb begin
    grant_id   = '0;
    grant_addr = '0;
    grant_len  = '0;
    for (int i = 0; i < NRD; i++) begin
      if (grant[i]) begin
        grant_id   = RD_ID[i];
        grant_addr = req_addr[i];
        grant_len  = req_len[i];
      end
    end
  end

  assign o_fetch_ar_ready = ar_fire && grant[RI_FETCH];
  assign o_ld_ar_ready    = {ar_fire && grant[RI_LD1], ar_fire && grant[RI_LD0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= ar_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      ar_id_r   <= grant_id;
      ar_addr_r <= grant_addr;
      ar_len_r  <= grant_len;
    end
  end

  assign o_axi_arvalid = ar_valid_r;
  assign o_axi_arid    = ar_id_r;
  assign o_axi_araddr  = ar_addr_r;
  assign o_axi_arlen   = ar_len_r;
  assign o_axi_arsize  = AXSIZE_BEAT;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arcache = AXCACHE;
  assign o_axi_arprot  = AXPROT;

  // ---------------------------------------------------------------- outstanding counters
  logic           r_fire;
  logic [NRD-1:0] r_done;
  logic [NRD-1:0] issue;

  assign o_axi_rready = 1'b1;
  assign r_fire       = i_axi_rvalid;
  assign issue        = ar_fire ? grant : '0;

  always_comb begin
    for (int i = 0; i < NRD; i++) begin
      r_done[i] = r_fire && i_axi_rlast && (i_axi_rid == RD_ID[i]);
    end
  end

  logic [ NRD-1:0][CNTW-1:0] cnt_nxt;
  logic [CNTW-1:0]           total_nxt;

  // At most one burst completes per cycle (one R beat per cycle).
  always_comb begin
    for (int i = 0; i < NRD; i++) begin
      cnt_nxt[i] = cnt_r[i] + CNTW'(issue[i]) - CNTW'(r_done[i]);
    end
    total_nxt = total_r + CNTW'(ar_fire) - CNTW'(|r_done);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r   <= '0;
      total_r <= '0;
    end else begin
      cnt_r   <= cnt_nxt;
      total_r <= total_nxt;
    end
  end

  assign o_rd_cnt   = cnt_r;
  assign o_rd_issue = issue;
  assign o_rd_done  = r_done;

  // ---------------------------------------------------------------- R capture, injection
  logic               rc_valid_r;
  logic [AXI_IDW-1:0] rc_id_r;
  logic [     WB-1:0] rc_data_r;
  logic [        1:0] rc_resp_r;
  logic               rc_last_r;
  logic [   NSUB-1:0] rc_poison_r;
  logic               inj_hit;
  logic               inj_shot_r;  // single-shot injection already applied
  logic               inj_done_r;
  logic [     WB-1:0] inj_flip;

  assign inj_hit  = r_fire && i_csr.inj_arm && (i_csr.inj_target == INJ_RDATA)
                    && (i_csr.inj_every || !inj_shot_r);
  // AXI read data: mask bits 0..63 flip data bits 0..63 of the beat (the register map);
  // the codeword-only bits 64..72 are not applied to bus data.
  assign inj_flip = inj_hit ? WB'(i_csr.inj_mask[63:0]) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rc_valid_r <= 1'b0;
      inj_shot_r <= 1'b0;
      inj_done_r <= 1'b0;
    end else begin
      rc_valid_r <= r_fire;
      inj_done_r <= inj_hit && !i_csr.inj_every;
      if (!i_csr.inj_arm) begin
        inj_shot_r <= 1'b0;
      end else if (inj_hit && !i_csr.inj_every) begin
        inj_shot_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire) begin
      rc_id_r     <= i_axi_rid;
      rc_data_r   <= i_axi_rdata ^ inj_flip;
      rc_resp_r   <= i_axi_rresp;
      rc_last_r   <= i_axi_rlast;
      rc_poison_r <= i_axi_rpoison;
    end
  end

  assign o_inj_done = inj_done_r;

  // ---------------------------------------------------------------- routing by RID
  logic            fb_push;
  logic            fb_push_ready;
  logic [ FEW-1:0] fb_rdata;
  logic [FBCW-1:0] fb_count;
  logic            fb_perr;
  logic            fb_pop;
  logic [NSUB-1:0] fb_dpar;
  logic            fb_cpar;

  assign fb_push       = rc_valid_r && (rc_id_r == AXI_ID_FETCH);

  assign o_ld_r_valid  = rc_valid_r && ((rc_id_r == AXI_ID_LOAD0) || (rc_id_r == AXI_ID_LOAD1));
  assign o_ld_r_ch     = (rc_id_r == AXI_ID_LOAD1);
  assign o_ld_r_data   = rc_data_r;
  assign o_ld_r_poison = rc_poison_r;
  assign o_ld_r_resp   = rc_resp_r;
  assign o_ld_r_last   = rc_last_r;

  ri_fifo #(
      .WIDTH (FEW),
      .DEPTH (FB),
      .PARITY(0)
  ) u_fetch_buf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(fb_push),
      .o_push_ready(fb_push_ready),
      .i_push_data ({fb_cpar, fb_dpar, rc_last_r, rc_resp_r, rc_poison_r, rc_data_r}),
      .o_pop_valid (o_fetch_r_valid),
      .i_pop_ready (i_fetch_r_ready),
      .o_pop_data  (fb_rdata),
      .o_count     (fb_count),
      .o_parity_err(fb_perr)
  );

  // Parity: computed on the push, checked on the head. A failing lane leaves poisoned; a
  // failing control field leaves as SLVERR, so the descriptor is rejected (the error
  // itself is fatal: a wrong last flag would misalign every later descriptor).
  logic [NSUB-1:0] fb_dbad;
  logic            fb_cbad;

  assign fb_dpar = NSUB'(lane_parity(
      (MAX_LANES * SUB_BITS)'(rc_data_r), MAX_LANES'(rc_poison_r), NSUB
  )) ^ NSUB'(i_fb_flip_data);
  assign fb_cpar = (^{rc_last_r, rc_resp_r}) ^ i_fb_flip_ctrl;
  assign fb_dbad = fb_rdata[WB+NSUB+3+:NSUB] ^ NSUB'(lane_parity(
      (MAX_LANES * SUB_BITS)'(fb_rdata[WB-1:0]), MAX_LANES'(fb_rdata[WB+:NSUB]), NSUB
  ));
  assign fb_cbad = fb_rdata[FEW-1] ^ (^fb_rdata[WB+NSUB+:3]);

  assign fb_pop = o_fetch_r_valid && i_fetch_r_ready;
  assign o_fetch_r_data = fb_rdata[WB-1:0];
  assign o_fetch_r_poison = fb_rdata[WB+:NSUB] | fb_dbad;
  assign o_fetch_r_resp = fb_cbad ? 2'b10 : fb_rdata[WB+NSUB+:2];
  assign o_fetch_r_last = fb_rdata[WB+NSUB+2];
  assign o_fb_push = fb_push;
  assign o_fb_par_data_err = fb_pop && (|fb_dbad);
  assign o_fb_par_ctrl_err = fb_pop && fb_cbad;

  // Credit: taken for the whole burst at AR grant, returned per beat the client pops.
  logic [FBCW-1:0] fetch_credit_nxt;

  always_comb begin
    fetch_credit_nxt = fetch_credit_r + FBCW'(fb_pop);
    if (ar_fire && grant[RI_FETCH]) begin
      fetch_credit_nxt = fetch_credit_nxt - FBCW'(i_fetch_ar_len) - FBCW'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_credit_r <= FBCW'(FB);
    end else begin
      fetch_credit_r <= fetch_credit_nxt;
    end
  end

  logic unused_ok;
  assign unused_ok = &{1'b0, grant_idx, fb_count, fb_perr, i_csr};

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid
      && $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen}
  ));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire |-> $onehot(
      grant
  ) && ((grant & elig) == grant));
  a_total_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total_r <= CNTW'(CFG.AXI_MAX_RD));
  a_fetch_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_r[RI_FETCH] <= CNTW'(LIM_FET));
  a_ld0_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_r[RI_LD0] <= CNTW'(LIM_LD));
  a_ld1_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_r[RI_LD1] <= CNTW'(LIM_LD));
  a_total_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(total_r) == 32'(cnt_r[0]) + 32'(cnt_r[1]) + 32'(cnt_r[2]));
  // A response never arrives for an ID with nothing outstanding (no underflow).
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid |-> (i_axi_rid == AXI_ID_FETCH && cnt_r[RI_FETCH] != '0)
                     || (i_axi_rid == AXI_ID_LOAD0 && cnt_r[RI_LD0] != '0)
                     || (i_axi_rid == AXI_ID_LOAD1 && cnt_r[RI_LD1] != '0));
  a_fetch_buf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fb_push |-> fb_push_ready);
  a_fetch_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch_ar_valid |-> i_fetch_ar_len < AXI_LENW'(FB));
  a_fetch_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch_ar_valid && !o_fetch_ar_ready |=> i_fetch_ar_valid
      && $stable(
      {i_fetch_ar_addr, i_fetch_ar_len}
  ));
  a_fetch_no_page_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch_ar_valid |-> (13'(i_fetch_ar_addr[11:0])
                          + (13'(i_fetch_ar_len) + 13'd1) * 13'(NBY)) <= 13'(4096));
`endif

endmodule
