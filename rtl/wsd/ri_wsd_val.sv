// ri_wsd_val: value fetch and realignment of the weight stream decoder. Each bundle takes
// one of NBQ slots (reserved before its reads are issued) that holds its tile
// descriptors and the NVW value words covering its bytes. A bundle that continues the
// previous bundle of its segment from the middle of a word takes that word from the
// carry register (the last word of the previous slot, kept by the window stage) and
// reads only the words after it, so each value word of a segment is read once. Fresh
// word i of a bundle goes to value port (i mod 2), so both ports read in parallel; each
// port keeps its requests in order and its own tag queue. When the oldest slot has all
// its words, the window stage shifts them to the bundle's first value byte (VWIN =
// TPC * 16 bytes, one poison bit per byte); the next stage cuts each tile's values out of
// the window (value j = j-th non-zero, INT8 one byte, BF16 two bytes little-endian, INT4
// the low nibble of byte j/2 for even j and its high nibble for odd j) with the poison
// of the bytes it is taken from as tile.poison[j], and pushes the tiles to the tile queue.
// Parity: value slots (FIFO ID 4) one bit per value word with its poison (data field)
// and per bundle descriptor (control field), checked at the window stage; read tags
// (FIFO ID 8) one bit each, checked when the response returns (a failing tag is not
// used). Flips come from the top, qualified by the write strobes o_wr_*.
// Ports: requests valid/ready to the port sharing (ri_wsd_rdmux), which drops the
// responses of reads taken before i_flush; responses in order, no backpressure.
// Latency: last word returned to tile push two cycles.
module ri_wsd_val
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_wsd_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA = spm_waddr_w(CFG),
    localparam int unsigned TPC = CFG.WSD_TPC,
    localparam int unsigned VWIN = TILE_ELEMS * TPC  // value window: TPC dense INT8 tiles
) (
    input  logic                           i_clk,             // clock
    input  logic                           i_rst_n,           // synchronous reset, active low
    /* verilator lint_off UNUSEDSIGNAL */  // dtype only
    input  layer_t                         i_layer,           // layer (element size)
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_flush,           // drop bundles and tags
    input  logic                           i_halt,            // stop issuing reads
    // bundles from the tile decoder
    input  logic                           i_bnd_valid,       // bundle offered
    output logic                           o_bnd_ready,       // a slot is free
    input  wsd_bhdr_t                      i_bnd_hdr,         // value bytes
    input  logic       [TPC-1:0]           i_bnd_vmask,       // valid tiles, a prefix
    input  wsd_btile_t [TPC-1:0]           i_bnd_tiles,       // tiles
    // scratchpad value ports
    output logic       [    1:0]           o_val_valid,       // read requests
    input  logic       [    1:0]           i_val_ready,       // requests accepted
    output logic       [    1:0][  WA-1:0] o_val_addr,        // word addresses
    input  logic       [    1:0]           i_val_rsp_valid,   // read data returned
    input  logic       [    1:0][  WB-1:0] i_val_rsp_data,    // words
    input  logic       [    1:0][NSUB-1:0] i_val_rsp_poison,  // poison per sub-word
    // tiles to the tile queue
    output logic       [TPC-1:0]           o_tp_mask,         // tiles pushed, a prefix
    output tile_t      [TPC-1:0]           o_tp_tiles,        // tiles with values
    input  logic                           i_tp_ready,        // queue has room for TPC
    // slot parity (FIFO ID 4): flips of this cycle's writes, errors at the window stage
    input  logic                           i_inj_data,        // flip this value word write
    input  logic                           i_inj_ctrl,        // flip this bundle's parity
    output logic                           o_wr_data,         // a value word is written
    output logic                           o_wr_ctrl,         // a bundle is taken
    output logic                           o_perr_data,       // bundle's value words failed
    output logic                           o_perr_ctrl,       // bundle descriptor failed
    // read-tag parity (FIFO ID 8)
    input  logic                           i_inj_tag,         // flip this tag push
    output logic                           o_wr_tag,          // a tag is pushed
    output logic                           o_perr_tag,        // a returned tag failed
    // status
    output logic                           o_idle             // no bundle, no read out
);

  localparam int unsigned WBY = WB / 8;
  localparam int unsigned WBYW = $clog2(WBY);
  localparam int unsigned NVW = (WBY - 1 + VWIN + WBY - 1) / WBY;  // words per bundle
  localparam int unsigned NJ = (NVW + 1) / 2;  // words per port per bundle
  localparam int unsigned NJ0 = (NVW + 1) / 2;  // fresh words on port 0, at most
  localparam int unsigned NJ1 = NVW / 2;  // fresh words on port 1, at most
  localparam int unsigned J0W = (NJ0 > 1) ? $clog2(NJ0) : 1;
  localparam int unsigned J1W = (NJ1 > 1) ? $clog2(NJ1) : 1;
  // Bundle slots: a slot lives from its reservation to the window stage, about
  // SPM_RD_LAT + 3 cycles. Eight keep one bundle per cycle going at Vision-inference
  // (TPC = 4); four give two thirds of one at TPC <= 2 (Sensor-hub), whose scheduler
  // takes at most four non-zeros, so at most one tile of four or fewer, per cycle.
  localparam int unsigned NBQ = (TPC > 2) ? 8 : 4;
  localparam int unsigned BQW = $clog2(NBQ);
  localparam int unsigned NWW = $clog2(NVW + 1);
  localparam int unsigned TAGQ = 8;
  localparam int unsigned OUT_W = 5;
  localparam int unsigned CATB = NVW * WBY;  // bytes of a slot's words
  localparam int unsigned VOW = $clog2(VWIN);  // byte offset inside the value window

  typedef struct packed {
    logic [BQW-1:0] slot;
    logic [NWW-1:0] widx;
  } vtag_t;
  localparam int unsigned VTW = $bits(vtag_t);

  // ------------------------------------------------------------ state
  wsd_bhdr_t bq_hdr_r[NBQ];
  logic [TPC-1:0] bq_vm_r[NBQ];
  wsd_btile_t [TPC-1:0] bq_t_r[NBQ];
  logic [WA-1:0] bq_w0_r[NBQ];
  logic [NWW-1:0] bq_nw_r[NBQ];
  logic bq_fw_r[NBQ];  // word 0 comes from the carry register
  logic [NWW-1:0] bq_got_r[NBQ];
  // Value words by port: fresh word i of a slot (its words after a carried one) is read
  // on port i mod 2 as that port's word i / 2 for the slot, and stored there, so each
  // word register has one writer; the window stage puts the words back in order.
  logic [NJ0-1:0][WB-1:0] bq_wd0_r[NBQ];
  logic [NJ0-1:0][NSUB-1:0] bq_wp0_r[NBQ];
  logic [NJ0-1:0] bq_wpar0_r[NBQ];  // even parity of each value word with its poison
  logic [NJ1-1:0][WB-1:0] bq_wd1_r[NBQ];
  logic [NJ1-1:0][NSUB-1:0] bq_wp1_r[NBQ];
  logic [NJ1-1:0] bq_wpar1_r[NBQ];
  logic bq_cpar_r[NBQ];  // even parity of the bundle descriptor (control field)
  logic cwpar_r;  // parity of the carried word
  logic cwbad_r;  // the carried word failed its check in the bundle that read it (reported)
  logic f3_perr_r;  // the bundle in the tile stage failed its data-field check
  logic [BQW-1:0] head_r;
  logic [BQW-1:0] tail_r;
  logic [BQW:0] cnt_r;
  logic [1:0][BQW-1:0] ip_r;  // slot served by each port
  logic [1:0][3:0] ij_r;  // word of the slot for each port (w = p + 2j)
  logic [1:0][BQW:0] pn_r;  // slots each port has still to pass
  logic [1:0] pend_r;  // request offered and not yet accepted
  logic [1:0][OUT_W-1:0] out_r;
  logic [WB-1:0] cw_r;  // carry: last word of the slot that left the window stage last
  logic [NSUB-1:0] cwp_r;
  logic f3_vld_r;
  logic [VWIN-1:0][7:0] f3_win_r;
  logic [VWIN-1:0] f3_wp_r;
  logic [TPC-1:0] f3_vm_r;
  wsd_btile_t [TPC-1:0] f3_t_r;

  // ------------------------------------------------------------ combinational signals
  logic acc;
  logic [NWW-1:0] nw_nxt;
  logic fw_nxt;
  logic [WBYW+6:0] last_lo;
  logic [1:0][NWW:0] pw;
  logic [1:0] p_adv;
  logic [1:0] p_req;
  logic [1:0] p_fire;
  logic [1:0] tq_ready;
  logic [1:0] tq_valid;
  vtag_t [1:0] tq_out;
  logic [1:0][VTW:0] tq_ent;  // {parity, tag}
  logic [1:0] tag_flip;
  logic [1:0] tag_bad;  // returned tag failed its parity check
  logic [1:0] rsp_keep;
  logic head_done;
  logic f2_fire;
  logic f3_take;
  logic [CATB-1:0][7:0] cat;
  logic [CATB-1:0] catp;
  /* verilator lint_off UNUSEDSIGNAL */  // only the window bytes are kept
  logic [CATB-1:0][7:0] cat_sh;
  logic [CATB-1:0] catp_sh;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WBYW-1:0] head_lo;
  logic [NWW-1:0] head_fresh;
  logic [WB-1:0] head_last;
  logic [NSUB-1:0] head_lastp;

  // ------------------------------------------------------------ slot allocation
  assign o_bnd_ready = (32'(cnt_r) < NBQ);
  assign acc         = i_bnd_valid && o_bnd_ready;
  assign last_lo     = (WBYW + 7)'(i_bnd_hdr.addr[WBYW-1:0]) + (WBYW + 7)'(i_bnd_hdr.nbytes) - 1'b1;
  assign nw_nxt      = (i_bnd_hdr.nbytes == '0) ? '0 : NWW'(last_lo >> WBYW) + 1'b1;
  // A continuing bundle that starts inside a word shares that word with the previous
  // bundle (bundles of a segment are contiguous and leave the window stage in order).
  assign fw_nxt      = i_bnd_hdr.cont && (i_bnd_hdr.addr[WBYW-1:0] != '0) && (nw_nxt != '0);

  // Control field of a slot: its bundle descriptor and the read plan derived from it.
  function automatic logic slot_cpar(input wsd_bhdr_t h, input logic [TPC-1:0] vm,
                                     input wsd_btile_t [TPC-1:0] t, input logic [WA-1:0] w0,
                                     input logic [NWW-1:0] nw, input logic fw);
    return ^{h, vm, t, w0, nw, fw};
  endfunction

  always_ff @(posedge i_clk) begin
    if (acc) begin
      bq_cpar_r[tail_r] <= slot_cpar(i_bnd_hdr, i_bnd_vmask, i_bnd_tiles, i_bnd_hdr.addr[
                                     WA+WBYW-1:WBYW], nw_nxt, fw_nxt) ^ (i_inj_ctrl && acc);
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc) begin
      bq_hdr_r[tail_r] <= i_bnd_hdr;
      bq_vm_r[tail_r]  <= i_bnd_vmask;
      bq_t_r[tail_r]   <= i_bnd_tiles;
      bq_w0_r[tail_r]  <= i_bnd_hdr.addr[WA+WBYW-1:WBYW];
      bq_nw_r[tail_r]  <= nw_nxt;
      bq_fw_r[tail_r]  <= fw_nxt;
    end
  end

  // ------------------------------------------------------------ read issue per port
  // A tag injection flips the parity of the first tag pushed (port 0 before port 1).
  assign tag_flip[0] = i_inj_tag && p_fire[0];
  assign tag_flip[1] = i_inj_tag && p_fire[1] && !p_fire[0];
  assign o_wr_tag    = |p_fire;

  for (genvar p = 0; p < 2; p++) begin : g_port
    vtag_t                      tq_in;
    /* verilator lint_off UNUSEDSIGNAL */  // ready/valid suffice; parity is checked here
    logic  [$clog2(TAGQ+1)-1:0] tq_count;
    logic                       tq_par;
    /* verilator lint_on UNUSEDSIGNAL */

    // Fresh words alternate between the ports, starting with port 0.
    assign pw[p] = (NWW + 1)'(bq_fw_r[ip_r[p]]) + (NWW + 1)'(p + 2 * ij_r[p]);
    // After a failed check no new read starts; a read already offered stays offered.
    assign p_req[p] = (pn_r[p] != '0) && (pw[p] < (NWW + 1)'(bq_nw_r[ip_r[p]])) && tq_ready[p] &&
        (!i_halt || pend_r[p]);
    assign o_val_valid[p] = p_req[p];
    assign o_val_addr[p] = bq_w0_r[ip_r[p]] + WA'(pw[p]);
    assign p_fire[p] = p_req[p] && i_val_ready[p];
    // The port leaves a slot after its last word, or at once when it has none there.
    assign p_adv[p] = (pn_r[p] != '0) && ((pw[p] >= (NWW + 1)'(bq_nw_r[ip_r[p]])) ||
        (p_fire[p] && (32'(pw[p]) + 2 >= 32'(bq_nw_r[ip_r[p]]))));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        ip_r[p] <= '0;
        ij_r[p] <= '0;
        pn_r[p] <= '0;
      end else begin
        if (p_adv[p]) begin
          ip_r[p] <= ip_r[p] + 1'b1;
          ij_r[p] <= '0;
        end else if (p_fire[p]) begin
          ij_r[p] <= ij_r[p] + 1'b1;
        end
        pn_r[p] <= pn_r[p] + (BQW + 1)'(acc) - (BQW + 1)'(p_adv[p]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        pend_r[p] <= 1'b0;
      end else begin
        pend_r[p] <= p_req[p] && !i_val_ready[p];
      end
    end

    assign tq_in.slot = ip_r[p];
    assign tq_in.widx = NWW'(ij_r[p]);  // the port's word of the slot

    ri_fifo #(
        .WIDTH(VTW + 1),
        .DEPTH(TAGQ)
    ) u_tagq (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_push_valid(p_fire[p]),
        .o_push_ready(tq_ready[p]),
        .i_push_data ({(^tq_in) ^ tag_flip[p], tq_in}),
        .o_pop_valid (tq_valid[p]),
        .i_pop_ready (i_val_rsp_valid[p]),
        .o_pop_data  (tq_ent[p]),
        .o_count     (tq_count),
        .o_parity_err(tq_par)
    );

    // The port sharing routes here only responses of reads taken since the last flush.
    // A tag that fails its parity check is not used (the word is not written).
    assign tq_out[p]   = tq_ent[p][VTW-1:0];
    assign tag_bad[p]  = i_val_rsp_valid[p] && (^tq_ent[p]);
    assign rsp_keep[p] = i_val_rsp_valid[p] && !tag_bad[p];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        out_r[p] <= '0;
      end else begin
        out_r[p] <= out_r[p] + OUT_W'(p_fire[p]) - OUT_W'(i_val_rsp_valid[p]);
      end
    end

  end

  assign o_perr_tag = |tag_bad;

  // Both ports write their words into the slots; two responses never share a word. A
  // data injection flips the parity of the first word written (port 0 before port 1).
  logic [1:0] inj_word;

  always_comb begin
    inj_word[0] = i_inj_data && rsp_keep[0];
    inj_word[1] = i_inj_data && rsp_keep[1] && !rsp_keep[0];
    o_wr_data   = |rsp_keep;
    o_wr_ctrl   = acc;
  end

  always_ff @(posedge i_clk) begin
    if (rsp_keep[0]) begin
      bq_wd0_r[tq_out[0].slot][J0W'(tq_out[0].widx)] <= i_val_rsp_data[0];
      bq_wp0_r[tq_out[0].slot][J0W'(tq_out[0].widx)] <= i_val_rsp_poison[0];
      bq_wpar0_r[tq_out[0].slot][J0W'(tq_out[0].widx)] <=
          (^{i_val_rsp_data[0], i_val_rsp_poison[0]}) ^ inj_word[0];
    end
    if (rsp_keep[1]) begin
      bq_wd1_r[tq_out[1].slot][J1W'(tq_out[1].widx)] <= i_val_rsp_data[1];
      bq_wp1_r[tq_out[1].slot][J1W'(tq_out[1].widx)] <= i_val_rsp_poison[1];
      bq_wpar1_r[tq_out[1].slot][J1W'(tq_out[1].widx)] <=
          (^{i_val_rsp_data[1], i_val_rsp_poison[1]}) ^ inj_word[1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NBQ; s++) begin
      if (!i_rst_n || (acc && tail_r == BQW'(s))) begin
        bq_got_r[s] <= '0;
      end else begin
        bq_got_r[s] <= bq_got_r[s] +
            NWW'(rsp_keep[0] && tq_out[0].slot == BQW'(s)) +
            NWW'(rsp_keep[1] && tq_out[1].slot == BQW'(s));
      end
    end
  end

  // ------------------------------------------------------------ slot ring
  assign head_fresh = bq_nw_r[head_r] - NWW'(bq_fw_r[head_r]);
  assign head_done = (cnt_r != '0) && (pn_r[0] < cnt_r) && (pn_r[1] < cnt_r) &&
      (bq_got_r[head_r] == head_fresh);
  assign f3_take = f3_vld_r && i_tp_ready;
  assign f2_fire = head_done && (!f3_vld_r || f3_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r <= '0;
      tail_r <= '0;
      cnt_r  <= '0;
    end else begin
      if (acc) begin
        tail_r <= tail_r + 1'b1;
      end
      if (f2_fire) begin
        head_r <= head_r + 1'b1;
      end
      cnt_r <= cnt_r + (BQW + 1)'(acc) - (BQW + 1)'(f2_fire);
    end
  end

  // ------------------------------------------------------------ window stage
  // Words of the head slot in order: fresh word i from port i mod 2, shifted up by one
  // word when word 0 is the carried word.
  logic [NVW-1:0][  WB-1:0] fr_d;
  logic [NVW-1:0][NSUB-1:0] fr_p;
  logic [NVW-1:0]           fr_par;
  logic [NVW-1:0][  WB-1:0] hw_d;
  logic [NVW-1:0][NSUB-1:0] hw_p;
  logic [NVW-1:0]           hw_par;

  always_comb begin
    for (int i = 0; i < NVW; i++) begin
      if (i % 2 == 0) begin
        fr_d[i]   = bq_wd0_r[head_r][i/2];
        fr_p[i]   = bq_wp0_r[head_r][i/2];
        fr_par[i] = bq_wpar0_r[head_r][i/2];
      end else begin
        fr_d[i]   = bq_wd1_r[head_r][i/2];
        fr_p[i]   = bq_wp1_r[head_r][i/2];
        fr_par[i] = bq_wpar1_r[head_r][i/2];
      end
    end
    for (int w = 0; w < NVW; w++) begin
      if (!bq_fw_r[head_r]) begin
        hw_d[w]   = fr_d[w];
        hw_p[w]   = fr_p[w];
        hw_par[w] = fr_par[w];
      end else if (w == 0) begin
        hw_d[w]   = cw_r;
        hw_p[w]   = cwp_r;
        hw_par[w] = cwpar_r;
      end else begin
        hw_d[w]   = fr_d[w-1];
        hw_p[w]   = fr_p[w-1];
        hw_par[w] = fr_par[w-1];
      end
    end
  end

  always_comb begin
    for (int w = 0; w < NVW; w++) begin
      for (int b = 0; b < WBY; b++) begin
        cat[w*WBY+b]  = hw_d[w][8*b+:8];
        catp[w*WBY+b] = hw_p[w][b/8];
        if (w == 0 && bq_fw_r[head_r]) begin
          cat[b]  = cw_r[8*b+:8];
          catp[b] = cwp_r[b/8];
        end
      end
    end
  end

  // Last word of the head slot, the carry of the next slot.
  always_comb begin
    head_last  = cw_r;
    head_lastp = cwp_r;
    for (int w = 0; w < NVW; w++) begin
      if (NWW'(w + 1) == bq_nw_r[head_r] && !(w == 0 && bq_fw_r[head_r])) begin
        head_last  = hw_d[w];
        head_lastp = hw_p[w];
      end
    end
  end

  // Parity of the head slot: each word it uses (the carried word from the carry
  // register) against its stored bit, and the descriptor against its bit. A carried word
  // is the last word of an earlier bundle of the segment: when it failed there, its
  // error was reported there, so it poisons this bundle without a second report.
  logic head_perr_data;  // a word of the bundle failed: its tiles are poisoned
  logic head_perr_new;  // a word failed that no earlier bundle reported
  logic head_perr_ctrl;
  logic head_lastpar;
  logic head_lastbad;
  logic carry_bad;

  always_comb begin
    carry_bad      = (^{cw_r, cwp_r}) != cwpar_r;
    head_perr_data = 1'b0;
    head_perr_new  = 1'b0;
    head_lastpar   = cwpar_r;
    head_lastbad   = cwbad_r;
    for (int w = 0; w < NVW; w++) begin
      if (NWW'(w) < bq_nw_r[head_r]) begin
        if (w == 0 && bq_fw_r[head_r]) begin
          head_perr_data = head_perr_data || carry_bad;
          head_perr_new  = head_perr_new || (carry_bad && !cwbad_r);
          head_lastbad   = carry_bad;
        end else begin
          head_perr_data = head_perr_data || ((^{hw_d[w], hw_p[w]}) != hw_par[w]);
          head_perr_new  = head_perr_new || ((^{hw_d[w], hw_p[w]}) != hw_par[w]);
        end
      end
      if (NWW'(w + 1) == bq_nw_r[head_r] && !(w == 0 && bq_fw_r[head_r])) begin
        head_lastpar = hw_par[w];
        head_lastbad = (^{hw_d[w], hw_p[w]}) != hw_par[w];
      end
    end
    head_perr_ctrl = slot_cpar(
      bq_hdr_r[head_r],
      bq_vm_r[head_r],
      bq_t_r[head_r],
      bq_w0_r[head_r],
      bq_nw_r[head_r],
      bq_fw_r[head_r]
    ) != bq_cpar_r[head_r];
    o_perr_data = f2_fire && head_perr_new;
    o_perr_ctrl = f2_fire && head_perr_ctrl;
  end

  always_ff @(posedge i_clk) begin
    if (f2_fire && bq_nw_r[head_r] != '0) begin
      cw_r    <= head_last;
      cwp_r   <= head_lastp;
      cwpar_r <= head_lastpar;
      cwbad_r <= head_lastbad;
    end
  end

  assign head_lo = bq_hdr_r[head_r].addr[WBYW-1:0];
  assign cat_sh  = cat >> {head_lo, 3'b000};
  assign catp_sh = catp >> head_lo;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      f3_vld_r <= 1'b0;
    end else if (f2_fire) begin
      f3_vld_r <= 1'b1;
    end else if (f3_take) begin
      f3_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f2_fire) begin
      f3_win_r  <= cat_sh[VWIN-1:0];
      f3_wp_r   <= catp_sh[VWIN-1:0];
      f3_vm_r   <= bq_vm_r[head_r];
      f3_t_r    <= bq_t_r[head_r];
      f3_perr_r <= head_perr_data;
    end
  end

  // ------------------------------------------------------------ tile values
  for (genvar k = 0; k < TPC; k++) begin : g_tile
    logic [VWIN-1:0][7:0] win_sh;
    logic [VWIN-1:0]      wp_sh;

    // The first tile of a bundle starts at window byte 0: no shifter for it.
    if (k == 0) begin : g_first
      assign win_sh = f3_win_r;
      assign wp_sh  = f3_wp_r;
    end else begin : g_later
      // A later tile of a bundle starts inside the window (its offset plus its value bytes,
      // at least one, fit VWIN), so the offset's bits below VWIN suffice for the shift.
      logic [VOW-1:0] sh;
      assign sh     = f3_t_r[k].boff[VOW-1:0];
      assign win_sh = f3_win_r >> {sh, 3'b000};
      assign wp_sh  = f3_wp_r >> sh;
    end
    // Values and their poison: value j < count takes the poison of the bytes it comes
    // from (INT8 byte j, BF16 bytes 2j and 2j + 1, INT4 byte j/2, whose other nibble is
    // value j +/- 1 or, for an odd count, padding that is not delivered). A bundle whose
    // value words failed their parity check is delivered with every poison bit set.
    always_comb begin
      o_tp_tiles[k]          = '0;
      o_tp_tiles[k].pattern  = f3_t_r[k].pattern;
      o_tp_tiles[k].count    = f3_t_r[k].count;
      o_tp_tiles[k].tcol     = f3_t_r[k].tcol;
      o_tp_tiles[k].entry    = f3_t_r[k].entry;
      o_tp_tiles[k].seg_last = f3_t_r[k].seg_last;
      o_tp_tiles[k].gend     = f3_t_r[k].gend;
      o_tp_tiles[k].job_last = f3_t_r[k].job_last;
      o_tp_tiles[k].pg_last  = f3_t_r[k].pg_last;
      o_tp_tiles[k].buf_id   = f3_t_r[k].buf_id;
      o_tp_tiles[k].bank     = f3_t_r[k].bank;
      o_tp_tiles[k].poison   = {TILE_ELEMS{f3_perr_r}};
      for (int j = 0; j < TILE_ELEMS; j++) begin
        if (5'(j) < f3_t_r[k].count) begin
          if (i_layer.wt_int4) begin
            o_tp_tiles[k].vals[j]   = {12'h000, win_sh[j/2][4*(j%2)+:4]};
            o_tp_tiles[k].poison[j] = wp_sh[j/2] || f3_perr_r;
          end else if (i_layer.dtype == DT_BF16) begin
            o_tp_tiles[k].vals[j]   = {win_sh[2*j+1], win_sh[2*j]};
            o_tp_tiles[k].poison[j] = wp_sh[2*j+1] || wp_sh[2*j] || f3_perr_r;
          end else begin
            o_tp_tiles[k].vals[j]   = {8'h00, win_sh[j]};
            o_tp_tiles[k].poison[j] = wp_sh[j] || f3_perr_r;
          end
        end
      end
    end
  end

  assign o_tp_mask = f3_vld_r ? f3_vm_r : '0;

  assign o_idle    = (cnt_r == '0) && !f3_vld_r && (out_r[0] == '0) && (out_r[1] == '0);

  // ------------------------------------------------------------ parameter checks
  if (NJ > 15) begin : g_nj_check
    $error("ri_wsd_val: too many value words per bundle");
  end

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */  // values and count only
  function automatic logic int4_vals_ok(input tile_t t);
    logic ok;
    ok = 1'b1;
    for (int v = 0; v < TILE_ELEMS; v++) begin
      if (t.vals[v][15:4] != '0 || (5'(v) >= t.count && t.vals[v] != '0)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
  a_tag_known0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_val_rsp_valid[0] |-> tq_valid[0])
  else $error("ri_wsd_val: port 0 response without an outstanding read");
  a_tag_known1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_val_rsp_valid[1] |-> tq_valid[1])
  else $error("ri_wsd_val: port 1 response without an outstanding read");
  a_port_word_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!rsp_keep[0] || 32'(tq_out[0].widx) < NJ0) && (!rsp_keep[1] || 32'(tq_out[1].widx) < NJ1))
  else $error("ri_wsd_val: port word beyond its slot storage");
  a_words_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (acc && i_bnd_hdr.nbytes != '0) |-> 32'(last_lo >> WBYW) < NVW)
  else $error("ri_wsd_val: bundle needs more words than a slot holds");
  // Word address of the carry register, to check that a carried word is the right one.
  logic          cw_vld_d;
  logic [WA-1:0] cw_addr_d;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cw_vld_d <= 1'b0;
    end else if (f2_fire && bq_nw_r[head_r] != '0) begin
      cw_vld_d  <= 1'b1;
      cw_addr_d <= bq_w0_r[head_r] + WA'(bq_nw_r[head_r] - 1'b1);
    end
  end
  a_carry_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (f2_fire && bq_fw_r[head_r]) |-> (cw_vld_d && cw_addr_d == bq_w0_r[head_r]))
  else $error("ri_wsd_val: carried word is not the first word of the bundle");
  a_req_stable0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_val_valid[0] && !i_val_ready[0]) |=>
      (o_val_valid[0] && $stable(
      o_val_addr[0]
  )))
  else $error("ri_wsd_val: port 0 request withdrawn or changed");
  a_req_stable1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_val_valid[1] && !i_val_ready[1]) |=>
      (o_val_valid[1] && $stable(
      o_val_addr[1]
  )))
  else $error("ri_wsd_val: port 1 request withdrawn or changed");
  for (genvar k = 1; k < TPC; k++) begin : g_a_boff
    a_later_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (f3_vld_r && f3_vm_r[k]) |-> 32'(f3_t_r[k].boff) < VWIN)
    else $error("ri_wsd_val: later tile of a bundle starts outside the value window");
  end
  a_first_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f3_vld_r |-> (f3_t_r[0].boff == '0))
  else $error("ri_wsd_val: first tile of a bundle does not start at window byte 0");
  // INT4: a value is one nibble (bits 15:4 zero) and nothing beyond count is delivered,
  // so the padding nibble of an odd count never reaches the scheduler.
  for (genvar k = 0; k < TPC; k++) begin : g_a_int4
    a_int4_vals :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_tp_mask[k] && i_layer.wt_int4) |-> int4_vals_ok(
        o_tp_tiles[k]
    ))
    else $error("ri_wsd_val: INT4 value beyond its nibble or beyond count");
  end
  // Poison is per value: no poison bit beyond count unless the bundle failed its parity.
  for (genvar k = 0; k < TPC; k++) begin : g_a_pois
    a_pois_in_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_tp_mask[k] && !f3_perr_r) |-> ((o_tp_tiles[k].poison >> o_tp_tiles[k].count) == '0))
    else $error("ri_wsd_val: value poison beyond the tile's count");
  end
  a_push_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((o_tp_mask & (o_tp_mask + 1'b1)) == '0))
  else $error("ri_wsd_val: pushed tiles not a prefix");
`endif

endmodule
