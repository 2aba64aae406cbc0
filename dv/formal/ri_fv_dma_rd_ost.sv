// ri_fv_dma_rd_ost: proof harness of the outstanding-read counters of the AXI manager's
// read half (ri_dma_axi_rd), unmodified. Clients and the AXI subordinate are free inputs
// within the DMA chapter's interface rules: the fetch client holds its request stable
// until accepted and asks for at most 16 beats; load requests may be withdrawn (abort);
// R beats carry one of the three read IDs and only for an ID with a burst accepted on AR
// and not yet completed by RLAST. The harness counts, per ID, AR handshakes minus RLAST
// handshakes on the AXI side.
// Properties, per ID (fetch, load 0, load 1) and in total: the counter never exceeds its
// limit (AXI_MAX_RD/2 per ID, AXI_MAX_RD in total); a request is never granted at its
// limit or at the total limit; no burst completes for an ID whose counter is zero; the
// counter equals the shadow count plus the request held in the AR register; the AR
// register holds one of the read IDs and is stable until ARREADY; a client handshake and
// the grant are the same event.
// Proof properties (FORMAL defined) are single boolean expressions on harness state; the
// same properties follow as concurrent SVA for simulation.
// Latency and handshakes: those of ri_dma_axi_rd (request to ARVALID one cycle).
module ri_fv_dma_rd_ost
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter  int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t        CFG    = cfg_select(CONFIG),
    localparam int unsigned WB     = CFG.WORD_BITS,
    localparam int unsigned NSUB   = WB / SUB_BITS,
    localparam int unsigned NRD    = 3,
    localparam int unsigned CNTW   = $clog2(CFG.AXI_MAX_RD + 1)
) (
    input  logic                          i_clk,             // clock
    input  logic                          i_rst_n,           // synchronous reset, active low
    input  csr_t                          i_csr,             // register file levels
    // descriptor fetch client
    input  logic                          i_fetch_ar_valid,
    input  logic [  AXI_AW-1:0]           i_fetch_ar_addr,
    input  logic [AXI_LENW-1:0]           i_fetch_ar_len,
    input  logic                          i_fetch_r_ready,
    // load channels
    input  logic [         1:0]           i_ld_ar_valid,
    input  logic [  AXI_AW-1:0]           i_ld_ar_addr0,
    input  logic [  AXI_AW-1:0]           i_ld_ar_addr1,
    input  logic [   BLENW-1:0]           i_ld_ar_len0,
    input  logic [   BLENW-1:0]           i_ld_ar_len1,
    // AXI subordinate
    input  logic                          i_axi_arready,
    input  logic                          i_axi_rvalid,
    input  logic [ AXI_IDW-1:0]           i_axi_rid,
    input  logic [      WB-1:0]           i_axi_rdata,
    input  logic [         1:0]           i_axi_rresp,
    input  logic                          i_axi_rlast,
    input  logic [    NSUB-1:0]           i_axi_rpoison,
    // observed outputs
    output logic [     NRD-1:0][CNTW-1:0] o_rd_cnt,
    output logic                          o_axi_arvalid,
    output logic [ AXI_IDW-1:0]           o_axi_arid
);

  localparam int unsigned RI_FETCH = 0;
  localparam int unsigned RI_LD0 = 1;
  localparam int unsigned RI_LD1 = 2;
  // Limits of the DMA chapter: AXI_MAX_RD / 2 per ID, AXI_MAX_RD in total.
  localparam int unsigned LIM_ID = CFG.AXI_MAX_RD / 2;
  localparam int unsigned LIM_TOT = CFG.AXI_MAX_RD;
  localparam logic [AXI_IDW-1:0] RD_ID[NRD] = '{AXI_ID_FETCH, AXI_ID_LOAD0, AXI_ID_LOAD1};
  localparam int unsigned SW = CNTW + 2;  // shadow counter width

  // ------------------------------------------------------------ design under proof
  logic                fetch_ar_ready;
  logic                fetch_r_valid;
  logic [      WB-1:0] fetch_r_data;
  logic [    NSUB-1:0] fetch_r_poison;
  logic [         1:0] fetch_r_resp;
  logic                fetch_r_last;
  logic [         1:0] ld_ar_ready;
  logic                ld_r_valid;
  logic                ld_r_ch;
  logic [      WB-1:0] ld_r_data;
  logic [    NSUB-1:0] ld_r_poison;
  logic [         1:0] ld_r_resp;
  logic                ld_r_last;
  logic [     NRD-1:0] rd_issue;
  logic [     NRD-1:0] rd_done;
  logic                inj_done;
  logic [  AXI_AW-1:0] axi_araddr;
  logic [AXI_LENW-1:0] axi_arlen;
  logic [         2:0] axi_arsize;
  logic [         1:0] axi_arburst;
  logic [         3:0] axi_arcache;
  logic [         2:0] axi_arprot;
  logic                axi_rready;

  ri_dma_axi_rd #(
      .CFG(CFG)
  ) u_rd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_csr           (i_csr),
      .i_fetch_ar_valid(i_fetch_ar_valid),
      .o_fetch_ar_ready(fetch_ar_ready),
      .i_fetch_ar_addr (i_fetch_ar_addr),
      .i_fetch_ar_len  (i_fetch_ar_len),
      .o_fetch_r_valid (fetch_r_valid),
      .i_fetch_r_ready (i_fetch_r_ready),
      .o_fetch_r_data  (fetch_r_data),
      .o_fetch_r_poison(fetch_r_poison),
      .o_fetch_r_resp  (fetch_r_resp),
      .o_fetch_r_last  (fetch_r_last),
      .i_ld_ar_valid   (i_ld_ar_valid),
      .o_ld_ar_ready   (ld_ar_ready),
      .i_ld_ar_addr    ({i_ld_ar_addr1, i_ld_ar_addr0}),
      .i_ld_ar_len     ({i_ld_ar_len1, i_ld_ar_len0}),
      .o_ld_r_valid    (ld_r_valid),
      .o_ld_r_ch       (ld_r_ch),
      .o_ld_r_data     (ld_r_data),
      .o_ld_r_poison   (ld_r_poison),
      .o_ld_r_resp     (ld_r_resp),
      .o_ld_r_last     (ld_r_last),
      .o_rd_cnt        (o_rd_cnt),
      .o_rd_issue      (rd_issue),
      .o_rd_done       (rd_done),
      .o_inj_done      (inj_done),
      .o_axi_arvalid   (o_axi_arvalid),
      .i_axi_arready   (i_axi_arready),
      .o_axi_arid      (o_axi_arid),
      .o_axi_araddr    (axi_araddr),
      .o_axi_arlen     (axi_arlen),
      .o_axi_arsize    (axi_arsize),
      .o_axi_arburst   (axi_arburst),
      .o_axi_arcache   (axi_arcache),
      .o_axi_arprot    (axi_arprot),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (axi_rready),
      .i_axi_rid       (i_axi_rid),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast),
      .i_axi_rpoison   (i_axi_rpoison)
  );

  // ------------------------------------------------------------ shadow counts
  logic [NRD-1:0]         ar_hs;  // AR handshake of the ID
  logic [NRD-1:0]         r_end;  // RLAST handshake of the ID
  logic [NRD-1:0]         ar_held;  // request of the ID waiting in the AR register
  logic [NRD-1:0]         client_hs;  // client request accepted
  logic [NRD-1:0][SW-1:0] sh_r;  // accepted on AR, not completed
  logic [NRD-1:0][SW-1:0] sh_nxt;
  logic [NRD-1:0]         cnt_ok;  // counter equals shadow plus held request
  logic [NRD-1:0]         sh_bound;  // bursts on the bus within the per-ID limit
  logic [NRD-1:0]         r_legal;  // an R beat of the ID is allowed
  logic [ SW-1:0]         cnt_sum;
  logic                   r_id_known;
  logic                   ar_id_known;

  assign client_hs = {
    i_ld_ar_valid[1] && ld_ar_ready[1],
    i_ld_ar_valid[0] && ld_ar_ready[0],
    i_fetch_ar_valid && fetch_ar_ready
  };

  always_comb begin
    cnt_sum     = '0;
    r_id_known  = 1'b0;
    ar_id_known = 1'b0;
    for (int unsigned i = 0; i < NRD; i++) begin
      ar_hs[i]    = o_axi_arvalid && i_axi_arready && (o_axi_arid == RD_ID[i]);
      ar_held[i]  = o_axi_arvalid && (o_axi_arid == RD_ID[i]);
      r_end[i]    = i_axi_rvalid && axi_rready && i_axi_rlast && (i_axi_rid == RD_ID[i]);
      r_legal[i]  = (i_axi_rid == RD_ID[i]) && (sh_r[i] != '0);
      sh_nxt[i]   = sh_r[i] + SW'(ar_hs[i]) - SW'(r_end[i]);
      cnt_ok[i]   = ((SW + 1)'(o_rd_cnt[i]) == (SW + 1)'(sh_r[i]) + (SW + 1)'(ar_held[i]));
      sh_bound[i] = (sh_r[i] <= SW'(LIM_ID));
      cnt_sum     = cnt_sum + SW'(o_rd_cnt[i]);
      r_id_known  = r_id_known || r_legal[i];
      ar_id_known = ar_id_known || ar_held[i];
    end
  end

  // ------------------------------------------------------------ environment history
  logic                fetch_wait_q;  // fetch request offered and not accepted
  logic [  AXI_AW-1:0] fetch_addr_q;
  logic [AXI_LENW-1:0] fetch_len_q;
  logic                ar_wait_q;  // AR offered and not accepted
  logic [ AXI_IDW-1:0] ar_id_q;
  logic                fetch_ok;
  logic                ar_stable;

  assign fetch_ok = (!fetch_wait_q || (i_fetch_ar_valid && i_fetch_ar_addr == fetch_addr_q &&
                     i_fetch_ar_len == fetch_len_q)) &&
                    (!i_fetch_ar_valid || i_fetch_ar_len < AXI_LENW'(MAX_BURST));
  assign ar_stable = !ar_wait_q || (o_axi_arvalid && o_axi_arid == ar_id_q);

  // ------------------------------------------------------------ registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sh_r         <= '0;
      fetch_wait_q <= 1'b0;
      ar_wait_q    <= 1'b0;
    end else begin
      sh_r         <= sh_nxt;
      fetch_wait_q <= i_fetch_ar_valid && !fetch_ar_ready;
      ar_wait_q    <= o_axi_arvalid && !i_axi_arready;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_addr_q <= i_fetch_ar_addr;
    fetch_len_q  <= i_fetch_ar_len;
    ar_id_q      <= o_axi_arid;
  end

  // ------------------------------------------------------------ proof properties
`ifdef FORMAL
  logic fv_init_r = 1'b1;
  always_ff @(posedge i_clk) begin
    fv_init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !fv_init_r || !i_rst_n);
  m_fetch :
  assume property (@(posedge i_clk) !i_rst_n || fetch_ok);
  m_r_legal :
  assume property (@(posedge i_clk) !i_rst_n || !i_axi_rvalid || r_id_known);

  p_fetch_limit :
  assert property (@(posedge i_clk) !i_rst_n || o_rd_cnt[RI_FETCH] <= CNTW'(LIM_ID));
  p_ld0_limit :
  assert property (@(posedge i_clk) !i_rst_n || o_rd_cnt[RI_LD0] <= CNTW'(LIM_ID));
  p_ld1_limit :
  assert property (@(posedge i_clk) !i_rst_n || o_rd_cnt[RI_LD1] <= CNTW'(LIM_ID));
  p_total_limit :
  assert property (@(posedge i_clk) !i_rst_n || cnt_sum <= SW'(LIM_TOT));
  p_issue_id :
  assert property (@(posedge i_clk)
    !i_rst_n || (rd_issue & {o_rd_cnt[2] >= CNTW'(LIM_ID), o_rd_cnt[1] >= CNTW'(LIM_ID),
                             o_rd_cnt[0] >= CNTW'(LIM_ID)}) == '0);
  p_issue_total :
  assert property (@(posedge i_clk) !i_rst_n || rd_issue == '0 || cnt_sum < SW'(LIM_TOT));
  p_no_underflow :
  assert property (@(posedge i_clk)
    !i_rst_n || (rd_done & {o_rd_cnt[2] == '0, o_rd_cnt[1] == '0, o_rd_cnt[0] == '0}) == '0);
  p_shadow :
  assert property (@(posedge i_clk) !i_rst_n || cnt_ok == '1);
  p_bus_limit :
  assert property (@(posedge i_clk) !i_rst_n || sh_bound == '1);
  p_issue_hs :
  assert property (@(posedge i_clk) !i_rst_n || rd_issue == client_hs);
  p_done_rlast :
  assert property (@(posedge i_clk) !i_rst_n || rd_done == r_end);
  p_ar_id :
  assert property (@(posedge i_clk) !i_rst_n || !o_axi_arvalid || ar_id_known);
  p_ar_stable :
  assert property (@(posedge i_clk) !i_rst_n || ar_stable);

  // Helper invariant (makes the total limit inductive): the internal total counter is the
  // sum of the per-ID counters.
  p_total_sum :
  assert property (@(posedge i_clk) !i_rst_n || SW'(u_rd.total_r) == cnt_sum);

  c_limits :
  cover property (@(posedge i_clk) i_rst_n && cnt_sum == SW'(LIM_TOT) && i_fetch_ar_valid);
  c_id_limit :
  cover property (@(posedge i_clk)
    i_rst_n && o_rd_cnt[RI_LD1] == CNTW'(LIM_ID) && i_ld_ar_valid[1] && r_end[RI_LD1]);
`endif

  // ------------------------------------------------------------ simulation SVA
`ifndef SYNTHESIS
  int unsigned sva_fails = 0;  // failed assertions, read by the simulation driver

  function automatic void fail(input string what);
    sva_fails++;
    $display("%0t SVA FAIL ri_fv_dma_rd_ost: %s", $time, what);
  endfunction

  e_fetch_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch_ar_valid && !fetch_ar_ready |=>
    i_fetch_ar_valid && $stable(
      {i_fetch_ar_addr, i_fetch_ar_len}
  ))
  else fail("fetch request changed before it was accepted");
  e_fetch_len :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch_ar_valid |-> i_fetch_ar_len < AXI_LENW'(MAX_BURST))
  else fail("fetch burst above 16 beats");
  e_r_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> r_id_known)
  else fail("R beat for an ID with nothing outstanding");

  for (genvar i = 0; i < NRD; i++) begin : g_sva
    a_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_cnt[i] <= CNTW'(LIM_ID))
    else fail($sformatf("ID %0d counter above its limit", i));
    a_issue_below :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_issue[i] |-> o_rd_cnt[i] < CNTW'(LIM_ID) && cnt_sum < SW'(LIM_TOT))
    else fail($sformatf("ID %0d issued at a limit", i));
    a_issue_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_issue[i] && !rd_done[i] |=> o_rd_cnt[i] == $past(
        o_rd_cnt[i]
    ) + 1'b1)
    else fail($sformatf("ID %0d issue not counted", i));
    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_done[i] |-> o_rd_cnt[i] != '0)
    else fail($sformatf("ID %0d completion with nothing outstanding", i));
    a_shadow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_ok[i])
    else fail($sformatf("ID %0d counter differs from issued minus completed", i));
    a_bus_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sh_bound[i])
    else fail($sformatf("ID %0d has more bursts on the bus than its limit", i));
  end
  a_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_sum <= SW'(LIM_TOT))
  else fail("total above AXI_MAX_RD");
  a_issue_hs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue == client_hs)
  else fail("issue event differs from the client handshake");
  a_done_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_done == r_end)
  else fail("completion event differs from the RLAST handshake");
  a_ar_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid |-> ar_id_known)
  else fail("ARID is not a read ID");
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_arid
  ))
  else fail("AR withdrawn or changed before ARREADY");
`endif

endmodule
