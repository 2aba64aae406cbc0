// ri_vpp_xpose: transpose buffer. Rows arrive one output channel at a time for all
// pixels; every pixel's channels are consecutive elements in the output (HWC; one byte
// INT8, two bytes BF16, i_esz2), so each pixel has a word register that gathers its
// elements at byte lane (address mod WORD_BITS/8) and a pending register that holds a
// completed word until the write port takes it. A word completes at its last element or
// at the job's last row (partial word, byte strobes). The issue logic sends a completing
// row only while the pixel's pending register is free (one credit per pixel, returned on
// o_credit_ret when the word moves to the output register), so a completed word never
// finds its pending register occupied. Pending words carry parity (FIFO ID 18): a data
// error poisons the failing sub-words, a control error drops the write (o_perr_*).
// Write port: the output register holds one word with address, strobes and per-64-bit
// poison until i_wr_ready (valid/ready, stable while waiting); the lowest-numbered
// pending pixel is loaded next. o_poison_cnt (registered) counts the poisoned sub-words
// of the write accepted in the previous cycle. The data registers are on a clock gated
// off while no row arrives and no word is pending. Latency: a completed word reaches the
// output register one cycle later at the earliest.
module ri_vpp_xpose
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned L    = CFG.NUM_LANES,
    localparam int unsigned WB   = CFG.WORD_BITS,
    localparam int unsigned NBY  = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA   = spm_waddr_w(CFG)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    // pixel addresses of the job (byte address of channel ch0)
    input  logic [   L-1:0][SPM_AW-1:0] i_pix_addr,
    // rows from the lane pipeline
    input  logic                        i_valid,
    input  logic                        i_first,
    input  logic                        i_last,
    input  logic [   L-1:0]             i_lane_mask,
    input  logic [   L-1:0]             i_comp_mask,
    input  logic                        i_esz2,        // two-byte elements (BF16 output)
    input  logic [   L-1:0][      15:0] i_y,           // INT8 element in [7:0]
    input  logic [   L-1:0]             i_poison,
    // credits to the issue logic
    output logic [   L-1:0]             o_credit_ret,
    // scratchpad write port
    output logic                        o_wr_valid,
    input  logic                        i_wr_ready,
    output logic [  WA-1:0]             o_wr_addr,
    output logic [  WB-1:0]             o_wr_data,
    output logic [ NBY-1:0]             o_wr_strb,
    output logic [NSUB-1:0]             o_wr_poison,
    output logic [     7:0]             o_poison_cnt,  // of the write accepted last cycle
    // parity of the pending words (FIFO ID 18)
    output logic                        o_pend_store,  // a pending word is stored
    input  logic                        i_flip_data,   // store it with inverted data parity
    input  logic                        i_flip_ctrl,   // ... or inverted control parity
    output logic                        o_perr_data,   // a word failed its data parity
    output logic                        o_perr_ctrl,   // a word failed its control parity
    input  logic                        i_test_en,     // clock-gate test enable
    output logic                        o_busy
);

  localparam int unsigned LB = $clog2(NBY);  // byte lane bits
  localparam int unsigned SUB_B = SUB_BITS / 8;  // bytes per poison sub-word
  localparam int unsigned PIX_W = (L > 1) ? $clog2(L) : 1;

  typedef struct packed {
    logic [WA-1:0]   addr;
    logic [WB-1:0]   data;
    logic [NBY-1:0]  strb;
    logic [NSUB-1:0] pois;
  } word_t;

  // ------------------------------------------------------------ per-pixel gather
  logic  [    L-1:0][  LB-1:0] lane_r;  // next byte lane of the pixel's word
  logic  [    L-1:0][  WA-1:0] waddr_r;  // word address of the word being gathered
  logic  [    L-1:0][  WB-1:0] acc_data_r;  // word being gathered
  logic  [    L-1:0][ NBY-1:0] acc_strb_r;  // its bytes written so far
  logic  [    L-1:0][NSUB-1:0] acc_pois_r;  // its poisoned sub-words
  word_t [    L-1:0]           pend_r;  // completed word waiting for the write port
  logic  [    L-1:0]           pend_v_r;
  word_t [    L-1:0]           merged;
  logic  [    L-1:0][  LB-1:0] cur_lane;
  logic  [    L-1:0][  WA-1:0] cur_waddr;
  logic  [    L-1:0]           take;  // pixel's pending word moves to the output register
  word_t                       out_r;  // write port register
  logic                        out_v_r;
  logic                        out_load;
  logic  [PIX_W-1:0]           sel;  // pending pixel loaded next
  logic                        sel_any;

  // Insert this row's byte into each pixel's word; on a job's first row the position
  // comes from the pixel's address instead of the running counters.
  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      cur_lane[p]    = i_first ? i_pix_addr[p][LB-1:0] : lane_r[p];
      cur_waddr[p]   = i_first ? WA'(i_pix_addr[p][SPM_AW-1:LB]) : waddr_r[p];
      merged[p].addr = cur_waddr[p];
      merged[p].data = acc_data_r[p];
      merged[p].strb = acc_strb_r[p];
      merged[p].pois = acc_pois_r[p];
      for (int unsigned b = 0; b < NBY; b++) begin
        if (32'(cur_lane[p]) == b) begin
          merged[p].data[8*b+:8]  = i_y[p][7:0];
          merged[p].strb[b]       = 1'b1;
          merged[p].pois[b/SUB_B] = acc_pois_r[p][b/SUB_B] | i_poison[p];
        end
        // the high byte of a BF16 element (elements are two-byte aligned)
        if (i_esz2 && (32'(cur_lane[p]) + 1 == b)) begin
          merged[p].data[8*b+:8]  = i_y[p][15:8];
          merged[p].strb[b]       = 1'b1;
          merged[p].pois[b/SUB_B] = acc_pois_r[p][b/SUB_B] | i_poison[p];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_v_r   <= '0;
      acc_strb_r <= '0;
      acc_pois_r <= '0;
    end else if (i_flush) begin
      pend_v_r   <= '0;
      acc_strb_r <= '0;
      acc_pois_r <= '0;
    end else begin
      for (int unsigned p = 0; p < L; p++) begin
        if (i_valid && i_lane_mask[p]) begin
          if (i_comp_mask[p]) begin
            acc_strb_r[p] <= '0;
            acc_pois_r[p] <= '0;
            pend_v_r[p]   <= 1'b1;
          end else begin
            acc_strb_r[p] <= merged[p].strb;
            acc_pois_r[p] <= merged[p].pois;
            pend_v_r[p]   <= pend_v_r[p] && !take[p];
          end
        end else begin
          pend_v_r[p] <= pend_v_r[p] && !take[p];
        end
      end
    end
  end

  // Gathered data, positions and pending words: datapath registers with enables, on a
  // clock gated off while no row arrives and no pending word waits.
  logic                   gclk;
  logic                   gate_en;
  logic [L-1:0]           store;  // pixel's completed word enters its pending register
  logic [L-1:0]           flip_pix;  // the injection applies to this pixel's word
  logic [L-1:0][NSUB-1:0] m_pd;  // parity of each sub-word with its poison bit
  logic [L-1:0]           m_pc;  // parity of the address and the strobes
  logic [L-1:0][NSUB-1:0] pend_pd_r;
  logic [L-1:0]           pend_pc_r;

  assign gate_en = i_valid || sel_any;

  ri_clk_gate u_cg (
      .i_clk    (i_clk),
      .i_en     (gate_en),
      .i_test_en(i_test_en),
      .o_gclk   (gclk)
  );

  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      store[p] = i_valid && i_lane_mask[p] && i_comp_mask[p];
    end
    flip_pix = store & (~store + L'(1));  // the lowest-numbered completing pixel
    for (int unsigned p = 0; p < L; p++) begin
      for (int unsigned j = 0; j < NSUB; j++) begin
        m_pd[p][j] = ^{merged[p].data[SUB_BITS*j+:SUB_BITS], merged[p].pois[j]}
                   ^ (i_flip_data && flip_pix[p]);
      end
      m_pc[p] = ^{merged[p].addr, merged[p].strb} ^ (i_flip_ctrl && flip_pix[p]);
    end
  end
  assign o_pend_store = |store;

  always_ff @(posedge gclk) begin
    for (int unsigned p = 0; p < L; p++) begin
      if (i_valid && i_lane_mask[p]) begin
        lane_r[p]  <= cur_lane[p] + (i_esz2 ? LB'(2) : LB'(1));
        waddr_r[p] <= i_comp_mask[p] ? cur_waddr[p] + WA'(1) : cur_waddr[p];
        if (i_comp_mask[p]) begin
          pend_r[p]    <= merged[p];
          pend_pd_r[p] <= m_pd[p];
          pend_pc_r[p] <= m_pc[p];
        end else begin
          acc_data_r[p] <= merged[p].data;
        end
      end
    end
  end

  // ------------------------------------------------------------ write port

  // Lowest-numbered pending pixel.
  always_comb begin
    sel     = '0;
    sel_any = 1'b0;
    for (int p = L - 1; p >= 0; p--) begin
      if (pend_v_r[p]) begin
        sel     = PIX_W'(p);
        sel_any = 1'b1;
      end
    end
  end

  assign out_load = sel_any && (!out_v_r || i_wr_ready);

  // Parity check of the word leaving its pending register: a data error poisons the
  // failing sub-words; a control error (address or strobes untrustworthy) drops the write.
  logic  [NSUB-1:0] sel_perr;
  logic             sel_cerr;
  word_t            sel_word;

  always_comb begin
    sel_word = pend_r[sel];
    for (int unsigned j = 0; j < NSUB; j++) begin
      sel_perr[j] = ^{sel_word.data[SUB_BITS*j+:SUB_BITS], sel_word.pois[j], pend_pd_r[sel][j]};
    end
    sel_cerr      = ^{sel_word.addr, sel_word.strb, pend_pc_r[sel]};
    sel_word.pois = sel_word.pois | sel_perr;
  end
  assign o_perr_data = out_load && (sel_perr != '0);
  assign o_perr_ctrl = out_load && sel_cerr;

  always_comb begin
    take = '0;
    if (out_load) begin
      take[sel] = 1'b1;
    end
  end
  assign o_credit_ret = take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_v_r <= 1'b0;
    end else if (i_flush) begin
      out_v_r <= 1'b0;
    end else if (out_load) begin
      out_v_r <= !sel_cerr;
    end else if (i_wr_ready) begin
      out_v_r <= 1'b0;
    end
  end

  always_ff @(posedge gclk) begin
    if (out_load) begin
      out_r <= sel_word;
    end
  end

  logic [$clog2(NSUB+1)-1:0] pois_cnt;

  ri_popcount #(
      .WIDTH(NSUB)
  ) u_pois_cnt (
      .i_data (out_r.pois),
      .o_count(pois_cnt)
  );

  assign o_wr_valid  = out_v_r;
  assign o_wr_addr   = out_r.addr;
  assign o_wr_data   = out_r.data;
  assign o_wr_strb   = out_r.strb;
  assign o_wr_poison = out_r.pois;
  logic [7:0] pcnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pcnt_r <= '0;
    end else begin
      pcnt_r <= (out_v_r && i_wr_ready) ? 8'(pois_cnt) : 8'd0;
    end
  end
  assign o_poison_cnt = pcnt_r;
  assign o_busy       = out_v_r || (|pend_v_r) || (pcnt_r != '0);

  // ------------------------------------------------------------ parameter checks
  if ((NBY & (NBY - 1)) != 0 || NBY < SUB_B) begin : g_bad_word
    $error("ri_vpp_xpose: word bytes must be a power of two of at least one sub-word");
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < L; p++) begin : g_a_pix
    // The credit rule: a completing row never meets an occupied pending register.
    a_pend_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && i_lane_mask[p] && i_comp_mask[p]) |-> (!pend_v_r[p] || take[p]))
    else $error("ri_vpp_xpose: pixel %0d completed a word over a pending one", p);
    // The issue logic's completion flags agree with the gathered byte position.
    a_comp_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && i_lane_mask[p]) |->
        (i_comp_mask[p] == ((32'(cur_lane[p]) == NBY - (i_esz2 ? 2 : 1)) || i_last)))
    else $error("ri_vpp_xpose: pixel %0d completion flag disagrees with its byte lane", p);
    a_even_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && i_lane_mask[p] && i_esz2) |-> (cur_lane[p][0] == 1'b0))
    else $error("ri_vpp_xpose: pixel %0d BF16 element not two-byte aligned", p);
  end
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_wr_valid && !i_wr_ready) |=> (o_wr_valid && $stable(
      out_r
  )))
  else $error("ri_vpp_xpose: write changed before it was accepted");
  // Strobes are non-empty and one contiguous byte range inside the word.
  a_strb_contig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> (o_wr_strb != '0
                    && ((o_wr_strb + (o_wr_strb & (~o_wr_strb + NBY'(1)))) & o_wr_strb) == '0))
  else $error("ri_vpp_xpose: write strobes empty or not contiguous");
  a_take_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take))
  else $error("ri_vpp_xpose: more than one pending word taken");
`endif

endmodule
