// ri_fv_dma_wr_ost: proof harness of the outstanding-write counters of the AXI manager's
// write half (ri_dma_axi_wr), unmodified. Clients and the AXI subordinate are free inputs
// within the DMA chapter's interface rules: the completion client holds its AW request
// stable until accepted and asks for at most 16 beats; B responses carry one of the two
// write IDs and only for an ID with a burst accepted on AW and not yet answered, and BVALID
// with BID is held until BREADY. The harness counts, per ID, AW handshakes minus B
// handshakes on the AXI side.
// Properties, per ID (completion, store) and in total: the counter never exceeds
// AXI_MAX_WR; a request is never granted at its limit or at the total limit; no response
// completes an ID whose counter is zero; the counter equals the shadow count plus the
// request held in the AW register; bursts on the bus stay within the limit; the AW
// register holds one of the write IDs and is stable until AWREADY; a client handshake and
// the grant are the same event.
// Proof properties (FORMAL defined) are single boolean expressions on harness state; the
// same properties follow as concurrent SVA for simulation.
// Latency and handshakes: those of ri_dma_axi_wr (request to AWVALID one cycle).
module ri_fv_dma_wr_ost
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter  int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t        CFG    = cfg_select(CONFIG),
    localparam int unsigned WB     = CFG.WORD_BITS,
    localparam int unsigned NBY    = WB / 8,
    localparam int unsigned NSUB   = WB / SUB_BITS,
    localparam int unsigned NWR    = 2,
    localparam int unsigned CNTW   = $clog2(CFG.AXI_MAX_WR + 1)
) (
    input  logic                          i_clk,           // clock
    input  logic                          i_rst_n,         // synchronous reset, active low
    // completion record client
    input  logic                          i_cpl_aw_valid,
    input  logic [  AXI_AW-1:0]           i_cpl_aw_addr,
    input  logic [AXI_LENW-1:0]           i_cpl_aw_len,
    input  logic                          i_cpl_w_valid,
    input  logic [      WB-1:0]           i_cpl_w_data,
    input  logic [     NBY-1:0]           i_cpl_w_strb,
    input  logic                          i_cpl_w_last,
    input  logic                          i_cpl_b_ready,
    // store channel
    input  logic                          i_st_aw_valid,
    input  logic [  AXI_AW-1:0]           i_st_aw_addr,
    input  logic [   BLENW-1:0]           i_st_aw_len,
    input  logic                          i_st_w_valid,
    input  logic [      WB-1:0]           i_st_w_data,
    input  logic [     NBY-1:0]           i_st_w_strb,
    input  logic [    NSUB-1:0]           i_st_w_poison,
    // AXI subordinate
    input  logic                          i_axi_awready,
    input  logic                          i_axi_wready,
    input  logic                          i_axi_bvalid,
    input  logic [ AXI_IDW-1:0]           i_axi_bid,
    input  logic [         1:0]           i_axi_bresp,
    // observed outputs
    output logic [     NWR-1:0][CNTW-1:0] o_wr_cnt,
    output logic                          o_axi_awvalid,
    output logic [ AXI_IDW-1:0]           o_axi_awid,
    output logic                          o_axi_bready
);

  localparam int unsigned WI_CPL = 0;
  localparam int unsigned WI_ST = 1;
  // Limits of the DMA chapter: AXI_MAX_WR per ID and in total.
  localparam int unsigned LIM_ID = CFG.AXI_MAX_WR;
  localparam int unsigned LIM_TOT = CFG.AXI_MAX_WR;
  localparam logic [AXI_IDW-1:0] WR_ID[NWR] = '{AXI_ID_CPL, AXI_ID_STORE};
  localparam int unsigned SW = CNTW + 2;  // shadow counter width

  // ------------------------------------------------------------ design under proof
  logic                cpl_aw_ready;
  logic                cpl_w_ready;
  logic                cpl_b_valid;
  logic [         1:0] cpl_b_resp;
  logic                st_aw_ready;
  logic                st_w_ready;
  logic                st_b_valid;
  logic [         1:0] st_b_resp;
  logic [     NWR-1:0] wr_issue;
  logic [     NWR-1:0] wr_done;
  logic [  AXI_AW-1:0] axi_awaddr;
  logic [AXI_LENW-1:0] axi_awlen;
  logic [         2:0] axi_awsize;
  logic [         1:0] axi_awburst;
  logic [         3:0] axi_awcache;
  logic [         2:0] axi_awprot;
  logic                axi_wvalid;
  logic [      WB-1:0] axi_wdata;
  logic [     NBY-1:0] axi_wstrb;
  logic                axi_wlast;
  logic [    NSUB-1:0] axi_wpoison;

  ri_dma_axi_wr #(
      .CFG(CFG)
  ) u_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cpl_aw_valid(i_cpl_aw_valid),
      .o_cpl_aw_ready(cpl_aw_ready),
      .i_cpl_aw_addr (i_cpl_aw_addr),
      .i_cpl_aw_len  (i_cpl_aw_len),
      .i_cpl_w_valid (i_cpl_w_valid),
      .o_cpl_w_ready (cpl_w_ready),
      .i_cpl_w_data  (i_cpl_w_data),
      .i_cpl_w_strb  (i_cpl_w_strb),
      .i_cpl_w_last  (i_cpl_w_last),
      .o_cpl_b_valid (cpl_b_valid),
      .i_cpl_b_ready (i_cpl_b_ready),
      .o_cpl_b_resp  (cpl_b_resp),
      .i_st_aw_valid (i_st_aw_valid),
      .o_st_aw_ready (st_aw_ready),
      .i_st_aw_addr  (i_st_aw_addr),
      .i_st_aw_len   (i_st_aw_len),
      .i_st_w_valid  (i_st_w_valid),
      .o_st_w_ready  (st_w_ready),
      .i_st_w_data   (i_st_w_data),
      .i_st_w_strb   (i_st_w_strb),
      .i_st_w_poison (i_st_w_poison),
      .o_st_b_valid  (st_b_valid),
      .o_st_b_resp   (st_b_resp),
      .o_wr_cnt      (o_wr_cnt),
      .o_wr_issue    (wr_issue),
      .o_wr_done     (wr_done),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (axi_awsize),
      .o_axi_awburst (axi_awburst),
      .o_axi_awcache (axi_awcache),
      .o_axi_awprot  (axi_awprot),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .o_axi_wpoison (axi_wpoison),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp)
  );

  // ------------------------------------------------------------ shadow counts
  logic [NWR-1:0]         aw_hs;  // AW handshake of the ID
  logic [NWR-1:0]         b_hs;  // B handshake of the ID
  logic [NWR-1:0]         aw_held;  // request of the ID waiting in the AW register
  logic [NWR-1:0]         client_hs;  // client request accepted
  logic [NWR-1:0][SW-1:0] sh_r;  // accepted on AW, not answered
  logic [NWR-1:0][SW-1:0] sh_nxt;
  logic [NWR-1:0]         cnt_ok;  // counter equals shadow plus held request
  logic [NWR-1:0]         sh_bound;  // bursts on the bus within the limit
  logic [ SW-1:0]         cnt_sum;
  logic [ SW-1:0]         sh_sum;
  logic                   b_id_known;
  logic                   aw_id_known;

  assign client_hs = {i_st_aw_valid && st_aw_ready, i_cpl_aw_valid && cpl_aw_ready};

  always_comb begin
    cnt_sum     = '0;
    sh_sum      = '0;
    b_id_known  = 1'b0;
    aw_id_known = 1'b0;
    for (int unsigned i = 0; i < NWR; i++) begin
      aw_hs[i]    = o_axi_awvalid && i_axi_awready && (o_axi_awid == WR_ID[i]);
      aw_held[i]  = o_axi_awvalid && (o_axi_awid == WR_ID[i]);
      b_hs[i]     = i_axi_bvalid && o_axi_bready && (i_axi_bid == WR_ID[i]);
      sh_nxt[i]   = sh_r[i] + SW'(aw_hs[i]) - SW'(b_hs[i]);
      cnt_ok[i]   = ((SW + 1)'(o_wr_cnt[i]) == (SW + 1)'(sh_r[i]) + (SW + 1)'(aw_held[i]));
      sh_bound[i] = (sh_r[i] <= SW'(LIM_ID));
      cnt_sum     = cnt_sum + SW'(o_wr_cnt[i]);
      sh_sum      = sh_sum + sh_r[i];
      b_id_known  = b_id_known || ((i_axi_bid == WR_ID[i]) && (sh_r[i] != '0));
      aw_id_known = aw_id_known || aw_held[i];
    end
  end

  // ------------------------------------------------------------ environment history
  logic                cpl_wait_q;  // completion AW offered and not accepted
  logic [  AXI_AW-1:0] cpl_addr_q;
  logic [AXI_LENW-1:0] cpl_len_q;
  logic                b_wait_q;  // B offered and not accepted
  logic [ AXI_IDW-1:0] bid_q;
  logic                aw_wait_q;  // AW offered and not accepted
  logic [ AXI_IDW-1:0] awid_q;
  logic                cpl_ok;
  logic                b_hold_ok;
  logic                aw_stable;

  assign cpl_ok = (!cpl_wait_q || (i_cpl_aw_valid && i_cpl_aw_addr == cpl_addr_q &&
                   i_cpl_aw_len == cpl_len_q)) &&
                  (!i_cpl_aw_valid || i_cpl_aw_len < AXI_LENW'(MAX_BURST));
  assign b_hold_ok = !b_wait_q || (i_axi_bvalid && i_axi_bid == bid_q);
  assign aw_stable = !aw_wait_q || (o_axi_awvalid && o_axi_awid == awid_q);

  // ------------------------------------------------------------ registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sh_r       <= '0;
      cpl_wait_q <= 1'b0;
      b_wait_q   <= 1'b0;
      aw_wait_q  <= 1'b0;
    end else begin
      sh_r       <= sh_nxt;
      cpl_wait_q <= i_cpl_aw_valid && !cpl_aw_ready;
      b_wait_q   <= i_axi_bvalid && !o_axi_bready;
      aw_wait_q  <= o_axi_awvalid && !i_axi_awready;
    end
  end

  always_ff @(posedge i_clk) begin
    cpl_addr_q <= i_cpl_aw_addr;
    cpl_len_q  <= i_cpl_aw_len;
    bid_q      <= i_axi_bid;
    awid_q     <= o_axi_awid;
  end

  // ------------------------------------------------------------ proof properties
`ifdef FORMAL
  logic fv_init_r = 1'b1;
  always_ff @(posedge i_clk) begin
    fv_init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !fv_init_r || !i_rst_n);
  m_cpl :
  assume property (@(posedge i_clk) !i_rst_n || cpl_ok);
  m_b_legal :
  assume property (@(posedge i_clk) !i_rst_n || !i_axi_bvalid || b_id_known);
  m_b_hold :
  assume property (@(posedge i_clk) !i_rst_n || b_hold_ok);

  p_cpl_limit :
  assert property (@(posedge i_clk) !i_rst_n || o_wr_cnt[WI_CPL] <= CNTW'(LIM_ID));
  p_st_limit :
  assert property (@(posedge i_clk) !i_rst_n || o_wr_cnt[WI_ST] <= CNTW'(LIM_ID));
  p_total_limit :
  assert property (@(posedge i_clk) !i_rst_n || cnt_sum <= SW'(LIM_TOT));
  p_issue_id :
  assert property (@(posedge i_clk)
    !i_rst_n || (wr_issue & {o_wr_cnt[1] >= CNTW'(LIM_ID), o_wr_cnt[0] >= CNTW'(LIM_ID)}) == '0);
  p_issue_total :
  assert property (@(posedge i_clk) !i_rst_n || wr_issue == '0 || cnt_sum < SW'(LIM_TOT));
  p_no_underflow :
  assert property (@(posedge i_clk)
    !i_rst_n || (wr_done & {o_wr_cnt[1] == '0, o_wr_cnt[0] == '0}) == '0);
  p_shadow :
  assert property (@(posedge i_clk) !i_rst_n || cnt_ok == '1);
  p_bus_limit :
  assert property (@(posedge i_clk) !i_rst_n || (sh_bound == '1 && sh_sum <= SW'(LIM_TOT)));
  p_issue_hs :
  assert property (@(posedge i_clk) !i_rst_n || wr_issue == client_hs);
  p_done_b :
  assert property (@(posedge i_clk) !i_rst_n || wr_done == b_hs);
  p_aw_id :
  assert property (@(posedge i_clk) !i_rst_n || !o_axi_awvalid || aw_id_known);
  p_aw_stable :
  assert property (@(posedge i_clk) !i_rst_n || aw_stable);

  // Helper invariant (makes the total limit inductive): the internal total counter is the
  // sum of the per-ID counters.
  p_total_sum :
  assert property (@(posedge i_clk) !i_rst_n || SW'(u_wr.total_r) == cnt_sum);

  c_limits :
  cover property (@(posedge i_clk) i_rst_n && cnt_sum == SW'(LIM_TOT) && i_cpl_aw_valid &&
                  i_st_aw_valid);
  c_id_limit :
  cover property (@(posedge i_clk) i_rst_n && o_wr_cnt[WI_ST] == CNTW'(LIM_ID) && b_hs[WI_ST]);
`endif

  // ------------------------------------------------------------ simulation SVA
`ifndef SYNTHESIS
  int unsigned sva_fails = 0;  // failed assertions, read by the simulation driver

  function automatic void fail(input string what);
    sva_fails++;
    $display("%0t SVA FAIL ri_fv_dma_wr_ost: %s", $time, what);
  endfunction

  e_cpl_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_aw_valid && !cpl_aw_ready |=>
    i_cpl_aw_valid && $stable(
      {i_cpl_aw_addr, i_cpl_aw_len}
  ))
  else fail("completion AW changed before it was accepted");
  e_cpl_len :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_aw_valid |-> i_cpl_aw_len < AXI_LENW'(MAX_BURST))
  else fail("completion burst above 16 beats");
  e_b_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> b_id_known)
  else fail("B for an ID with nothing outstanding");
  e_b_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_bvalid && !o_axi_bready |=> i_axi_bvalid && $stable(
      i_axi_bid
  ))
  else fail("B withdrawn before BREADY");

  for (genvar i = 0; i < NWR; i++) begin : g_sva
    a_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_cnt[i] <= CNTW'(LIM_ID))
    else fail($sformatf("ID %0d counter above its limit", i));
    a_issue_below :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_issue[i] |-> o_wr_cnt[i] < CNTW'(LIM_ID) && cnt_sum < SW'(LIM_TOT))
    else fail($sformatf("ID %0d issued at a limit", i));
    a_issue_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_issue[i] && !wr_done[i] |=> o_wr_cnt[i] == $past(
        o_wr_cnt[i]
    ) + 1'b1)
    else fail($sformatf("ID %0d issue not counted", i));
    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_done[i] |-> o_wr_cnt[i] != '0)
    else fail($sformatf("ID %0d response with nothing outstanding", i));
    a_shadow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_ok[i])
    else fail($sformatf("ID %0d counter differs from issued minus completed", i));
    a_bus_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sh_bound[i])
    else fail($sformatf("ID %0d has more bursts on the bus than its limit", i));
  end
  a_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cnt_sum <= SW'(LIM_TOT) && sh_sum <= SW'(LIM_TOT))
  else fail("total above AXI_MAX_WR");
  a_issue_hs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_issue == client_hs)
  else fail("issue event differs from the client handshake");
  a_done_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_done == b_hs)
  else fail("completion event differs from the B handshake");
  a_aw_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |-> aw_id_known)
  else fail("AWID is not a write ID");
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awid
  ))
  else fail("AW withdrawn or changed before AWREADY");
`endif

endmodule
