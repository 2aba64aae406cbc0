// ri_vpp_res: residual reader. The residual tensor has the output layout, so a pixel's
// residual elements for the job's channels are one contiguous byte run from
// i_res_addr[p] (element ch0); rows consume them channel by channel, one element per
// pixel per row. Each pixel has a two-word buffer: its current word, from which the row
// takes the element at the pixel's byte lane, and the next word, prefetched. On i_start
// (with i_en) every valid pixel's run is read word by word: a request register is loaded
// from the pixels that have words left and a free buffer slot (read in flight counts as
// taken), in round-robin order, and offered on the requester port until the read port
// arbiter takes it (i_rd_ready) with the pixel as tag. Every read the port accepted
// (i_acc, i_acc_tag) is tracked for SPM_RD_LAT cycles; its response is written into its
// pixel's buffer. o_avail[p] is high when pixel p's current word is present (always with the
// residual off or for lanes without a pixel). i_pop (a row issued) advances every valid
// pixel's byte lane by the element size; the current word is dropped at its last element
// or at the job's last row. i_flush empties the buffers and marks tracked reads for
// discard. Latency: an element is available SPM_RD_LAT + 2 cycles after its pixel
// becomes eligible, at the earliest; the reader keeps two words per pixel ahead.
module ri_vpp_res
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG   = CFG_VISION,
    localparam int unsigned L     = CFG.NUM_LANES,
    localparam int unsigned WB    = CFG.WORD_BITS,
    localparam int unsigned NBY   = WB / 8,
    localparam int unsigned NSUB  = WB / SUB_BITS,
    localparam int unsigned WA    = spm_waddr_w(CFG),
    localparam int unsigned PIX_W = (L > 1) ? $clog2(L) : 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    // job
    input  logic                         i_start,          // pixel addresses are valid
    input  logic                         i_en,             // the layer adds a residual
    input  logic                         i_esz2,           // two-byte elements (BF16)
    input  logic [     10:0]             i_nbytes,         // bytes per pixel, 1..1024
    input  logic [    L-1:0]             i_lane_mask,      // lanes holding a pixel
    input  logic [    L-1:0][SPM_AW-1:0] i_res_addr,       // byte address of element ch0
    // requester port of the shared scratchpad read port
    output logic                         o_rd_valid,
    input  logic                         i_rd_ready,
    output logic [   WA-1:0]             o_rd_addr,
    output logic [PIX_W-1:0]             o_rd_tag,         // pixel of the read
    input  logic                         i_acc,            // the port accepted a read of ours
    input  logic [PIX_W-1:0]             i_acc_tag,        // ... its pixel
    input  logic [   WB-1:0]             i_rd_rsp_data,    // response bus (every requester)
    input  logic [ NSUB-1:0]             i_rd_rsp_poison,
    output logic                         o_rsp_mine,       // this cycle's response is ours
    output logic                         o_rsp_store,      // a word is stored (FIFO ID 17)
    input  logic                         i_rsp_flip,       // store it with inverted parity
    input  logic                         i_test_en,        // clock-gate test enable
    // elements of the next row
    output logic [    L-1:0]             o_avail,
    output logic [    L-1:0][      15:0] o_elem,
    output logic [    L-1:0]             o_elem_poison,    // poisoned or failed parity
    output logic                         o_perr,           // a used word failed parity
    input  logic                         i_pop,            // a row was issued
    input  logic                         i_row_last,       // it is the job's last row
    // status
    output logic                         o_busy,
    output logic                         o_rd_busy         // tracked reads (incl. discarded)
);

  localparam int unsigned LB = $clog2(NBY);
  localparam int unsigned D = 2;  // words buffered per pixel
  localparam int unsigned LAT = SPM_RD_LAT;
  localparam int unsigned SUB_B = SUB_BITS / 8;
  localparam int unsigned SUB_W = (NSUB > 1) ? $clog2(NSUB) : 1;

  logic                               en_r;  // the job reads a residual
  logic                               esz2_r;
  logic [    L-1:0]                   mask_r;
  logic [    L-1:0][  11:0]           wleft_r;  // words still to request
  logic [    L-1:0][WA-1:0]           waddr_r;  // next word to request
  logic [    L-1:0][   1:0]           cnt_r;  // words held
  logic [    L-1:0][   1:0]           infl_r;  // words requested, not yet arrived
  logic [    L-1:0][LB-1:0]           lane_r;  // byte lane of the current element
  logic [    L-1:0]                   wp_r;  // buffer slot of the next arriving word
  logic [    L-1:0]                   rp_r;  // buffer slot of the current word
  logic [    L-1:0][ D-1:0][  WB-1:0] buf_r;
  logic [    L-1:0][ D-1:0][NSUB-1:0] bpois_r;
  logic [    L-1:0][ D-1:0][NSUB-1:0] bpar_r;  // parity of each sub-word and its poison
  logic [    L-1:0]                   elig;
  logic [    L-1:0]                   grant;
  logic [PIX_W-1:0]                   grant_idx;
  logic                               req_v_r;  // request register
  logic [PIX_W-1:0]                   req_pix_r;
  logic [   WA-1:0]                   req_addr_r;
  logic                               rd_acc;
  logic                               req_load;
  logic [    L-1:0]                   ld;  // pixel's word enters the request register
  logic [    L-1:0]                   arr;  // pixel's word arrives
  logic [    L-1:0]                   drop;  // pixel's current word is used up

  // ------------------------------------------------------------ job set-up
  logic [    L-1:0][  11:0]           nwords;

  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      nwords[p] = ((12'(i_res_addr[p][LB-1:0]) + 12'(i_nbytes) - 12'd1) >> LB) + 12'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r <= 1'b0;
    end else if (i_flush) begin
      en_r <= 1'b0;
    end else if (i_start) begin
      en_r <= i_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      esz2_r <= i_esz2;
      mask_r <= i_lane_mask;
    end
  end

  // ------------------------------------------------------------ request register
  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      elig[p] = en_r && mask_r[p] && (wleft_r[p] != '0) && ((32'(cnt_r[p]) + 32'(infl_r[p])) < D);
    end
  end

  ri_rr_arb #(
      .N(L)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (elig),
      .i_advance  (req_load),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  assign rd_acc   = req_v_r && i_rd_ready;
  assign req_load = (elig != '0) && (!req_v_r || rd_acc) && !i_flush;
  assign ld       = req_load ? grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_v_r <= 1'b0;
    end else if (i_flush) begin
      req_v_r <= 1'b0;
    end else if (req_load) begin
      req_v_r <= 1'b1;
    end else if (rd_acc) begin
      req_v_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_pix_r  <= grant_idx;
      req_addr_r <= waddr_r[grant_idx];
    end
  end

  assign o_rd_valid = req_v_r;
  assign o_rd_addr  = req_addr_r;
  assign o_rd_tag   = req_pix_r;

  // ------------------------------------------------------------ response tracking
  logic [LAT:1]            trk_vld_r;
  logic [LAT:1]            trk_keep_r;
  logic [LAT:1][PIX_W-1:0] trk_pix_r;
  logic                    in_port_r;  // a read handed off waits in the port register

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
    trk_pix_r[1] <= i_acc_tag;
    for (int unsigned k = 2; k <= LAT; k++) begin
      trk_pix_r[k] <= trk_pix_r[k-1];
    end
  end

  assign o_rsp_mine = trk_vld_r[LAT];

  always_comb begin
    arr = '0;
    if (trk_keep_r[LAT] && !i_flush) begin
      arr[trk_pix_r[LAT]] = 1'b1;
    end
  end

  // ------------------------------------------------------------ per-pixel buffers
  logic [LB-1:0] step;  // element size in bytes
  logic [LB-1:0] lane_end;  // byte lane of a word's last element

  assign step     = esz2_r ? LB'(2) : LB'(1);
  assign lane_end = esz2_r ? LB'(NBY - 2) : LB'(NBY - 1);

  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      drop[p] = i_pop && en_r && mask_r[p] && ((lane_r[p] == lane_end) || i_row_last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wleft_r <= '0;
      cnt_r   <= '0;
      infl_r  <= '0;
      wp_r    <= '0;
      rp_r    <= '0;
    end else if (i_flush) begin
      wleft_r <= '0;
      cnt_r   <= '0;
      infl_r  <= '0;
      wp_r    <= '0;
      rp_r    <= '0;
    end else begin
      for (int unsigned p = 0; p < L; p++) begin
        if (i_start) begin
          wleft_r[p] <= (i_en && i_lane_mask[p]) ? nwords[p] : '0;
          cnt_r[p]   <= '0;
          infl_r[p]  <= '0;
          wp_r[p]    <= 1'b0;
          rp_r[p]    <= 1'b0;
        end else begin
          if (ld[p]) begin
            wleft_r[p] <= wleft_r[p] - 12'd1;
          end
          infl_r[p] <= infl_r[p] + 2'(ld[p]) - 2'(arr[p]);
          cnt_r[p]  <= cnt_r[p] + 2'(arr[p]) - 2'(drop[p]);
          if (arr[p]) begin
            wp_r[p] <= !wp_r[p];
          end
          if (drop[p]) begin
            rp_r[p] <= !rp_r[p];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < L; p++) begin
      if (i_start) begin
        waddr_r[p] <= WA'(i_res_addr[p][SPM_AW-1:LB]);
        lane_r[p]  <= i_res_addr[p][LB-1:0];
      end else begin
        if (ld[p]) begin
          waddr_r[p] <= waddr_r[p] + WA'(1);
        end
        if (i_pop && mask_r[p]) begin
          lane_r[p] <= lane_r[p] + step;
        end
      end
    end
  end

  // Word buffers, on a clock gated to the arrival cycles (the largest registers here).
  logic            gclk;
  logic [NSUB-1:0] rsp_par;  // even parity of each sub-word with its poison bit

  ri_clk_gate u_cg (
      .i_clk    (i_clk),
      .i_en     (trk_vld_r[LAT]),
      .i_test_en(i_test_en),
      .o_gclk   (gclk)
  );

  always_comb begin
    for (int unsigned j = 0; j < NSUB; j++) begin
      rsp_par[j] = ^{i_rd_rsp_data[SUB_BITS*j+:SUB_BITS], i_rd_rsp_poison[j]} ^ i_rsp_flip;
    end
  end
  assign o_rsp_store = |arr;

  always_ff @(posedge gclk) begin
    for (int unsigned p = 0; p < L; p++) begin
      if (arr[p]) begin
        buf_r[p][wp_r[p]]   <= i_rd_rsp_data;
        bpois_r[p][wp_r[p]] <= i_rd_rsp_poison;
        bpar_r[p][wp_r[p]]  <= rsp_par;
      end
    end
  end

  // A word's parity error is reported once, at its first use.
  logic [L-1:0][D-1:0] rep_r;  // the slot's error was reported
  logic [L-1:0]        eperr;  // the element's sub-word fails its parity check
  logic [L-1:0]        new_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_r <= '0;
    end else begin
      for (int unsigned p = 0; p < L; p++) begin
        if (arr[p]) begin
          rep_r[p][wp_r[p]] <= 1'b0;
        end
        if (new_err[p]) begin
          rep_r[p][rp_r[p]] <= 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------ element extraction
  logic [L-1:0][   WB+7:0] head;  // current word, a zero byte above it
  logic [L-1:0][SUB_W-1:0] esub;  // sub-word of the element

  always_comb begin
    for (int unsigned p = 0; p < L; p++) begin
      head[p] = {8'h00, buf_r[p][rp_r[p]]};
      esub[p] = SUB_W'(32'(lane_r[p]) >> $clog2(SUB_B));
      o_avail[p] = !en_r || !mask_r[p] || (cnt_r[p] != '0);
      o_elem[p] = head[p][8*lane_r[p]+:16];
      eperr[p]         = ^{head[p][SUB_BITS*esub[p]+:SUB_BITS], bpois_r[p][rp_r[p]][esub[p]],
                           bpar_r[p][rp_r[p]][esub[p]]};
      o_elem_poison[p] = bpois_r[p][rp_r[p]][esub[p]] || eperr[p];
      new_err[p] = i_pop && en_r && mask_r[p] && eperr[p] && !rep_r[p][rp_r[p]];
    end
  end
  assign o_perr = |new_err;

  always_comb begin
    o_busy = req_v_r || in_port_r || (|trk_vld_r);
    for (int unsigned p = 0; p < L; p++) begin
      if (cnt_r[p] != '0 || infl_r[p] != '0 || wleft_r[p] != '0) begin
        o_busy = 1'b1;
      end
    end
  end
  assign o_rd_busy = in_port_r || (|trk_vld_r);

  // ------------------------------------------------------------ parameter checks
  if (NBY < SUB_B || (NBY & (NBY - 1)) != 0) begin : g_bad_word
    $error("ri_vpp_res: word bytes must be a power of two of at least one sub-word");
  end

`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
      o_rd_addr
  )))
  else $error("ri_vpp_res: read request changed before it was accepted");
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("ri_vpp_res: job started while residual words are pending");
  a_pop_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (&o_avail))
  else $error("ri_vpp_res: row issued without its residual elements");
  a_even_elem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_start && i_en && i_esz2) |-> ((i_res_addr[0][0] == 1'b0) && (i_nbytes[0] == 1'b0)))
  else $error("ri_vpp_res: BF16 residual elements must be two-byte aligned");
  for (genvar p = 0; p < L; p++) begin : g_a_pix
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arr[p] |-> (cnt_r[p] < 2'(D) && infl_r[p] != '0))
    else $error("ri_vpp_res: pixel %0d word arrived without a request or room", p);
    a_drop_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) drop[p] |-> (cnt_r[p] != '0))
    else $error("ri_vpp_res: pixel %0d used a word it does not hold", p);
  end
`endif

endmodule
