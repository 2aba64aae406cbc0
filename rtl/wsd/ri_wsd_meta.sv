// ri_wsd_meta: metadata fetch of the weight stream decoder. Each segment from the walker
// takes one of NMB metadata buffers (reserved before any read is issued) and reads the
// header words of its first min(i_layer.ks_cols, tiles left in the block row) tiles and
// the column-index words of the tiles after its first one, up to the tile that ends the
// segment; every index of a fetched word is used. Header words go on the metadata port
// (through a request register, ri_req_reg), column words on a value port the value
// fetcher leaves idle (ri_wsd_rdmux); two issue pointers walk the buffers in order, so a
// segment's header and column reads overlap and later segments are prefetched while one
// streams. A segment of a gend job (null or not) then reads its scale record's word on
// the metadata port and keeps the record's 64-bit sub-word and poison bit; another
// marker-only segment reads nothing. The walker's base-table load takes the metadata
// port in cycles without a segment read; its reads are tagged and routed back to it.
// Parity (control fields): buffers (FIFO ID 6) one even-parity bit per header, column
// and scale word (with its poison) and one over the descriptor and read plan, checked
// when the tile decoder uses the head buffer; read tags (FIFO ID 7) one bit each, checked
// when the response returns (a failing tag is not used). Flips come from the top.
// Ports: one header (or load) read and one column read per cycle, valid/ready,
// responses in order SPM_RD_LAT cycles after acceptance, no backpressure; after i_flush
// the metadata port's earlier responses are counted and dropped (the port sharing drops
// the column reads'). Output: the oldest complete segment, held until i_mseg_pop.
module ri_wsd_meta
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_wsd_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA = spm_waddr_w(CFG),
    localparam int unsigned WBY = WB / 8,
    localparam int unsigned WBYW = $clog2(WBY),
    localparam int unsigned KS = kslice_cols(CFG),
    localparam int unsigned HW = (WBY - 4 + 4 * KS + WBY - 1) / WBY,
    localparam int unsigned CW = (WBY - 2 + 2 * KS + WBY - 1) / WBY
) (
    input logic i_clk,  // clock
    input logic i_rst_n,  // synchronous reset, active low
    /* verilator lint_off UNUSEDSIGNAL */  // header and column bases and dtype only
    input layer_t i_layer,  // layer of the running command
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_flush,  // drop buffers and tags
    input logic i_halt,  // stop issuing reads
    // segments from the walker
    input logic i_seg_valid,  // segment offered
    output logic o_seg_ready,  // a metadata buffer is free
    input wsd_seg_t i_seg,  // segment
    input logic i_seg_par,  // its stored parity bit
    // base-table load reads of the walker
    input logic i_ld_req_valid,  // load read offered
    output logic o_ld_req_ready,  // load read accepted
    input wsd_ld_tag_t i_ld_req_tag,  // item address and kind
    output logic o_ld_rsp_valid,  // load read returned
    output wsd_ld_tag_t o_ld_rsp_tag,  // its tag
    output logic [WB-1:0] o_ld_rsp_data,  // word
    output logic [NSUB-1:0] o_ld_rsp_poison,  // poison per sub-word
    // scratchpad metadata port
    output logic o_meta_valid,  // read request
    input logic i_meta_ready,  // request accepted
    output logic [WA-1:0] o_meta_addr,  // word address
    input logic i_meta_rsp_valid,  // read data returned
    input logic [WB-1:0] i_meta_rsp_data,  // word
    input logic [NSUB-1:0] i_meta_rsp_poison,  // poison per sub-word
    // column-index reads on the value ports (through the port sharing)
    output logic o_col_valid,  // column read offered
    input logic i_col_ready,  // column read accepted
    output logic [WA-1:0] o_col_addr,  // word address
    output wsd_ctag_t o_col_tag,  // buffer and word
    input logic [1:0] i_col_rsp_valid,  // column word per port
    input wsd_ctag_t [1:0] i_col_rsp_tag,  // its tag
    input logic [1:0][WB-1:0] i_col_rsp_data,  // word
    input logic [1:0][NSUB-1:0] i_col_rsp_poison,  // poison per sub-word
    // segment with its metadata, to the tile decoder
    output logic o_mseg_valid,  // oldest segment complete
    output wsd_seg_t o_mseg,  // segment (saddr zero: the record is read here)
    output logic [HW-1:0][WB-1:0] o_mseg_hdr,  // header words
    output logic [HW-1:0][NSUB-1:0] o_mseg_hpois,  // their poison
    output logic [CW-1:0][WB-1:0] o_mseg_col,  // column-index words
    output logic [CW-1:0][NSUB-1:0] o_mseg_cpois,  // their poison
    output logic [WBYW-3:0] o_mseg_hoff,  // first header, dword in word 0
    output logic [WBYW-2:0] o_mseg_coff,  // second tile's column, halfword
    output logic [SUB_BITS-1:0] o_mseg_sc,  // scale record (gend)
    output logic o_mseg_scp,  // its poison
    input logic i_mseg_pop,  // tile decoder is done with it
    input logic i_mseg_use,  // tile decoder uses it
    // parity: flips of this cycle's writes, errors of used entries
    input logic i_inj_meta,  // flip this buffer write
    output logic o_wr_meta,  // a buffer write
    output logic o_perr_meta,  // head buffer failed
    input logic i_inj_tag,  // flip this tag push
    output logic o_wr_tag,  // a tag push
    output logic o_perr_tag,  // returned tag failed
    // status
    output logic o_idle  // no buffer held, no read out
);

  localparam int unsigned NWW = MWW;  // word index within a buffer (HW + 1 + CW <= 7)
  localparam int unsigned TAGQ = 8;  // reads outstanding
  localparam int unsigned OUT_W = 5;
  localparam int unsigned SUBW = (NSUB > 1) ? $clog2(NSUB) : 1;  // sub-word index

  typedef struct packed {
    logic            ld;    // load read of the walker
    logic [MBW-1:0]  slot;  // metadata buffer
    logic [NWW-1:0]  widx;  // word within the buffer: headers first, then columns
    logic            sc;    // the scale-record word of the segment
    logic [SUBW-1:0] ssub;  // with sc: sub-word of the record
    wsd_ld_tag_t     ltag;
  } mtag_t;
  localparam int unsigned MTW = $bits(mtag_t);

  // ------------------------------------------------------------ state
  wsd_seg_t mb_seg_r[NMB];
  logic [WA-1:0] mb_hw0_r[NMB];
  logic [WA-1:0] mb_cw0_r[NMB];
  logic [NWW-1:0] mb_nh_r[NMB];
  logic [NWW-1:0] mb_ni_r[NMB];  // metadata-port reads: headers, then the scale word
  logic [WA-1:0] mb_sw_r[NMB];  // scale-record word
  logic [SUBW-1:0] mb_ssub_r[NMB];  // scale-record sub-word
  logic [SUB_BITS-1:0] mb_sc_r[NMB];  // scale record
  logic mb_scp_r[NMB];  // its poison
  logic mb_spar_r[NMB];  // even parity of the scale record with its poison
  logic [NWW-1:0] mb_nc_r[NMB];
  logic [NWW-1:0] mb_got_r[NMB];
  logic [WBYW-3:0] mb_hoff_r[NMB];
  logic [WBYW-2:0] mb_coff_r[NMB];
  logic [HW-1:0][WB-1:0] mb_hdr_r[NMB];
  logic [HW-1:0][NSUB-1:0] mb_hp_r[NMB];
  logic [CW-1:0][WB-1:0] mb_col_r[NMB];
  logic [CW-1:0][NSUB-1:0] mb_cp_r[NMB];
  logic [HW-1:0] mb_hpar_r[NMB];  // even parity of each header word with its poison
  logic [CW-1:0] mb_cpar_r[NMB];  // even parity of each column word with its poison
  logic mb_dpar_r[NMB];  // even parity of the segment descriptor and read plan
  logic [MBW-1:0] head_r;
  logic [MBW-1:0] tail_r;
  logic [MBW-1:0] iss_r;  // header issue: buffer
  logic [MBW:0] cnt_r;
  logic [MBW:0] n_iss_r;  // buffers with header reads still to issue
  logic [NWW-1:0] iss_w_r;  // header issue: word
  logic [OUT_W-1:0] out_r;
  logic [OUT_W-1:0] drop_r;
  logic pend_r;  // header or scale read offered and not yet accepted
  logic [MBW-1:0] ciss_r;  // column issue: buffer
  logic [MBW:0] n_ciss_r;  // buffers with column reads to issue
  logic [NWW-1:0] ciss_w_r;  // column issue: word
  logic [OUT_W-1:0] cout_r;  // column reads outstanding since the last flush
  logic cpend_r;  // column read offered, not accepted

  // ------------------------------------------------------------ combinational signals
  logic seg_acc;
  logic [TIDX_W-1:0] rowlen;
  logic [KS:0] seg_len;  // headers to read, 1..KS
  logic [KS:0] seg_ncol;  // column indices to read, 0..KS
  logic [TIDX_W-1:0] ks;  // tile columns of the layer's K-slice (BF16: KS / 2)
  /* verilator lint_off UNUSEDSIGNAL */  // bits above the scratchpad size wrap
  logic [SPM_AW-1:0] ha0;
  logic [SPM_AW-1:0] ca0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WBYW+5:0] ha1_lo;
  logic [WBYW+5:0] ca1_lo;
  logic [NWW-1:0] nh_nxt;
  logic [NWW-1:0] nc_nxt;
  logic [NWW-1:0] ni_nxt;
  logic [SUBW-1:0] ssub_nxt;
  logic iss_sc;  // the header issue is at the scale word
  logic iss_adv;
  logic c_req;
  logic c_fire;
  logic c_adv;
  logic [1:0] crsp_keep;
  logic [1:0] c_nrsp;
  logic seg_req;
  logic rq_valid;  // request into the metadata port's request register
  logic rq_ready;
  logic [WA-1:0] rq_addr;
  logic seg_fire;
  logic ld_fire;
  logic port_fire;
  logic [WA-1:0] seg_addr;
  logic tagq_ready;
  logic tagq_valid;
  mtag_t tagq_in;
  mtag_t tagq_out;
  logic [MTW:0] tagq_ent;  // {parity, tag}
  /* verilator lint_off UNUSEDSIGNAL */  // ready/valid suffice; parity is checked here
  logic [$clog2(TAGQ+1)-1:0] tagq_count;
  logic tagq_par;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tag_bad;  // returned tag failed its parity check
  logic rsp_keep;
  logic rsp_use;  // response of a read since the flush whose tag passed
  logic rsp_seg;
  logic pop;

  // ------------------------------------------------------------ buffer allocation
  assign o_seg_ready = (32'(cnt_r) < NMB);
  assign seg_acc     = i_seg_valid && o_seg_ready;

  // Read extent of a segment. Only the low address bits are added to the header and
  // column counts, so the word counts come from short adders.
  always_comb begin
    rowlen   = i_seg.tile_end - i_seg.tile;
    ks       = TIDX_W'(i_layer.ks_cols);
    seg_len  = (rowlen > ks) ? (KS + 1)'(ks) : (KS + 1)'(rowlen);
    seg_ncol = (rowlen > ks) ? (KS + 1)'(ks) : (KS + 1)'(rowlen - 1'b1);
    ha0      = i_layer.wt_hdr_base + SPM_AW'({i_seg.tile, 2'b00});
    ca0      = i_layer.wt_col_base + SPM_AW'({i_seg.tile, 1'b0}) + SPM_AW'(2);
    ha1_lo   = (WBYW + 6)'(ha0[WBYW-1:0]) + (WBYW + 6)'({seg_len, 2'b00}) - (WBYW + 6)'(4);
    ca1_lo   = (WBYW + 6)'(ca0[WBYW-1:0]) + (WBYW + 6)'({seg_ncol, 1'b0}) - (WBYW + 6)'(2);
    nh_nxt   = NWW'(ha1_lo >> WBYW) + 1'b1;
    nc_nxt   = (seg_ncol == '0) ? '0 : NWW'(ca1_lo >> WBYW) + 1'b1;
    if (i_seg.null_seg) begin
      nh_nxt = '0;
      nc_nxt = '0;
    end
    ni_nxt   = nh_nxt + NWW'(i_seg.gend);
    // 64-bit sub-word of the record within its word (none to select in a 64-bit word).
    ssub_nxt = (NSUB > 1) ? SUBW'(i_seg.saddr[SPM_AW-1:3]) : '0;
  end

  // Buffer-write injection: the first write of the cycle in the order descriptor, header
  // word, column word of port 0, of port 1.
  logic       flip_desc;
  logic       flip_hdr;
  logic [1:0] flip_col;

  assign o_wr_meta   = seg_acc || rsp_seg || (crsp_keep != '0);
  assign flip_desc   = i_inj_meta && seg_acc;
  assign flip_hdr    = i_inj_meta && rsp_seg && !seg_acc;
  assign flip_col[0] = i_inj_meta && crsp_keep[0] && !seg_acc && !rsp_seg;
  assign flip_col[1] = i_inj_meta && crsp_keep[1] && !crsp_keep[0] && !seg_acc && !rsp_seg;

  // The segment's part of the descriptor parity is the bit stored with it in the segment
  // queue (checked there when it was popped), so only the read plan is added here.
  // The record address is kept as its word and sub-word (mb_sw_r, mb_ssub_r), so the
  // descriptor copy holds it as zero and its parity moves into the stored bit.
  wsd_seg_t seg_st;

  always_comb begin
    seg_st       = i_seg;
    seg_st.saddr = '0;
  end

  always_ff @(posedge i_clk) begin
    if (seg_acc) begin
      mb_dpar_r[tail_r] <= i_seg_par ^ (^i_seg.saddr) ^ (^{ha0[WA+WBYW-1:WBYW], ca0[WA+WBYW-1:WBYW], nh_nxt,
                                          nc_nxt, ha0[WBYW-1:2], ca0[WBYW-1:1], ni_nxt,
                                          i_seg.saddr[WA+WBYW-1:WBYW], ssub_nxt}) ^ flip_desc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seg_acc) begin
      mb_seg_r[tail_r]  <= seg_st;
      mb_hw0_r[tail_r]  <= ha0[WA+WBYW-1:WBYW];
      mb_cw0_r[tail_r]  <= ca0[WA+WBYW-1:WBYW];
      mb_nh_r[tail_r]   <= nh_nxt;
      mb_nc_r[tail_r]   <= nc_nxt;
      mb_ni_r[tail_r]   <= ni_nxt;
      mb_sw_r[tail_r]   <= i_seg.saddr[WA+WBYW-1:WBYW];
      mb_ssub_r[tail_r] <= ssub_nxt;
      mb_hoff_r[tail_r] <= ha0[WBYW-1:2];
      mb_coff_r[tail_r] <= ca0[WBYW-1:1];
    end
  end

  // ------------------------------------------------------------ header read issue
  // After a failed check no new read starts; a read already offered stays offered.
  // Header words first, then (gend) the scale-record word.
  // The port serves the segments' reads first and the base-table load's in the cycles
  // without one; a refused request of either stays offered (the request register holds
  // the one it took).
  assign seg_req = (!i_halt || pend_r) && (n_iss_r != '0) && (mb_ni_r[iss_r] != '0) && tagq_ready;
  assign iss_sc = (iss_w_r == mb_nh_r[iss_r]);
  assign seg_addr = iss_sc ? mb_sw_r[iss_r] : mb_hw0_r[iss_r] + WA'(iss_w_r);
  assign rq_valid = seg_req || (i_ld_req_valid && tagq_ready);
  assign rq_addr = seg_req ? seg_addr : i_ld_req_tag.addr[WA+WBYW-1:WBYW];
  assign o_ld_req_ready = !seg_req && rq_ready && tagq_ready;
  assign seg_fire = seg_req && rq_ready;
  assign ld_fire = !seg_req && i_ld_req_valid && tagq_ready && rq_ready;
  assign port_fire = seg_fire || ld_fire;
  // A buffer is done issuing after its last word, or at once when it needs none.
  assign iss_adv = (n_iss_r != '0) &&
      ((mb_ni_r[iss_r] == '0) || (seg_fire && (iss_w_r == mb_ni_r[iss_r] - 1'b1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      iss_r   <= '0;
      iss_w_r <= '0;
    end else if (iss_adv) begin
      iss_r   <= iss_r + 1'b1;
      iss_w_r <= '0;
    end else if (seg_fire) begin
      iss_w_r <= iss_w_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pend_r <= 1'b0;
    end else begin
      pend_r <= seg_req && !rq_ready;
    end
  end

  // Request register of the metadata port: valid and address to the scratchpad come
  // from registers; it is not flushed (a read taken is issued and counted outstanding).
  /* verilator lint_off UNUSEDSIGNAL */  // the outstanding count covers held requests
  logic rq_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  ri_req_reg #(
      .WIDTH(WA)
  ) u_rreq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_drop (1'b0),
      .i_valid(rq_valid),
      .o_ready(rq_ready),
      .i_data (rq_addr),
      .o_valid(o_meta_valid),
      .i_ready(i_meta_ready),
      .o_data (o_meta_addr),
      .o_busy (rq_busy)
  );

  // ------------------------------------------------------------ column read issue
  // The port sharing discards the column responses of reads taken before a flush.
  assign c_req = (!i_halt || cpend_r) && (n_ciss_r != '0) && (mb_nc_r[ciss_r] != '0) &&
      (32'(cout_r) < TAGQ);
  assign o_col_valid = c_req;
  assign o_col_addr = mb_cw0_r[ciss_r] + WA'(ciss_w_r);
  assign o_col_tag.slot = ciss_r;
  assign o_col_tag.widx = ciss_w_r;
  assign c_fire = c_req && i_col_ready;
  assign c_adv = (n_ciss_r != '0) &&
      ((mb_nc_r[ciss_r] == '0) || (c_fire && (ciss_w_r == mb_nc_r[ciss_r] - 1'b1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ciss_r   <= '0;
      ciss_w_r <= '0;
      cpend_r  <= 1'b0;
    end else begin
      if (c_adv) begin
        ciss_r   <= ciss_r + 1'b1;
        ciss_w_r <= '0;
      end else if (c_fire) begin
        ciss_w_r <= ciss_w_r + 1'b1;
      end
      cpend_r <= c_req && !i_col_ready;
    end
  end

  always_comb begin
    tagq_in      = '0;
    tagq_in.ld   = !seg_req;
    tagq_in.slot = iss_r;
    tagq_in.widx = iss_w_r;
    tagq_in.sc   = seg_req && iss_sc;
    tagq_in.ssub = mb_ssub_r[iss_r];
    tagq_in.ltag = i_ld_req_tag;
  end

  assign o_wr_tag = port_fire;

  ri_fifo #(
      .WIDTH(MTW + 1),
      .DEPTH(TAGQ)
  ) u_tagq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(port_fire),
      .o_push_ready(tagq_ready),
      .i_push_data ({(^tagq_in) ^ (i_inj_tag && port_fire), tagq_in}),
      .o_pop_valid (tagq_valid),
      .i_pop_ready (rsp_keep),
      .o_pop_data  (tagq_ent),
      .o_count     (tagq_count),
      .o_parity_err(tagq_par)
  );

  // ------------------------------------------------------------ responses
  // Responses to reads issued before a flush are counted off and dropped. A tag that
  // fails its parity check is not used: the word goes nowhere.
  assign tagq_out   = tagq_ent[MTW-1:0];
  assign rsp_keep   = i_meta_rsp_valid && (drop_r == '0);
  assign tag_bad    = rsp_keep && (^tagq_ent);
  assign rsp_use    = rsp_keep && !tag_bad;
  assign rsp_seg    = rsp_use && !tagq_out.ld;
  assign o_perr_tag = tag_bad && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r  <= '0;
      drop_r <= '0;
    end else begin
      // A read accepted in the flush cycle is outstanding like the earlier ones.
      out_r <= out_r + OUT_W'(port_fire) - OUT_W'(i_meta_rsp_valid);
      if (i_flush) begin
        drop_r <= out_r + OUT_W'(port_fire) - OUT_W'(i_meta_rsp_valid);
      end else if (i_meta_rsp_valid && drop_r != '0) begin
        drop_r <= drop_r - 1'b1;
      end
    end
  end

  assign c_nrsp    = 2'(i_col_rsp_valid[0]) + 2'(i_col_rsp_valid[1]);
  assign crsp_keep = i_col_rsp_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cout_r <= '0;
    end else begin
      cout_r <= cout_r + OUT_W'(c_fire) - OUT_W'(c_nrsp);
    end
  end

  assign o_ld_rsp_valid  = rsp_use && tagq_out.ld && !i_flush;
  assign o_ld_rsp_tag    = tagq_out.ltag;
  assign o_ld_rsp_data   = i_meta_rsp_data;
  assign o_ld_rsp_poison = i_meta_rsp_poison;

  always_ff @(posedge i_clk) begin
    if (rsp_seg && tagq_out.sc) begin
      mb_sc_r[tagq_out.slot] <= i_meta_rsp_data[SUB_BITS*tagq_out.ssub+:SUB_BITS];
      mb_scp_r[tagq_out.slot] <= i_meta_rsp_poison[tagq_out.ssub];
      mb_spar_r[tagq_out.slot] <= (^{i_meta_rsp_data[SUB_BITS*tagq_out.ssub+:SUB_BITS],
                                     i_meta_rsp_poison[tagq_out.ssub]}) ^ flip_hdr;
    end
    if (rsp_seg && !tagq_out.sc) begin
      mb_hdr_r[tagq_out.slot][tagq_out.widx] <= i_meta_rsp_data;
      mb_hp_r[tagq_out.slot][tagq_out.widx]  <= i_meta_rsp_poison;
      for (int w = 0; w < HW; w++) begin
        if (tagq_out.widx == NWW'(w)) begin
          mb_hpar_r[tagq_out.slot][w] <= (^{i_meta_rsp_data, i_meta_rsp_poison}) ^ flip_hdr;
        end
      end
    end
    // Two column responses in one cycle are different words.
    for (int p = 0; p < 2; p++) begin
      if (crsp_keep[p]) begin
        mb_col_r[i_col_rsp_tag[p].slot][i_col_rsp_tag[p].widx] <= i_col_rsp_data[p];
        mb_cp_r[i_col_rsp_tag[p].slot][i_col_rsp_tag[p].widx]  <= i_col_rsp_poison[p];
        for (int w = 0; w < CW; w++) begin
          if (i_col_rsp_tag[p].widx == NWW'(w)) begin
            mb_cpar_r[i_col_rsp_tag[p].slot][w] <= (^{i_col_rsp_data[p], i_col_rsp_poison[p]}) ^
                flip_col[p];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NMB; s++) begin
      if (!i_rst_n || (seg_acc && tail_r == MBW'(s))) begin
        mb_got_r[s] <= '0;
      end else begin
        mb_got_r[s] <= mb_got_r[s] + NWW'(rsp_seg && tagq_out.slot == MBW'(s)) +
            NWW'(crsp_keep[0] && i_col_rsp_tag[0].slot == MBW'(s)) +
            NWW'(crsp_keep[1] && i_col_rsp_tag[1].slot == MBW'(s));
      end
    end
  end

  // ------------------------------------------------------------ ring pointers
  assign pop = i_mseg_pop && o_mseg_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r   <= '0;
      tail_r   <= '0;
      cnt_r    <= '0;
      n_iss_r  <= '0;
      n_ciss_r <= '0;
    end else begin
      if (seg_acc) begin
        tail_r <= tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= head_r + 1'b1;
      end
      cnt_r    <= cnt_r + (MBW + 1)'(seg_acc) - (MBW + 1)'(pop);
      n_iss_r  <= n_iss_r + (MBW + 1)'(seg_acc) - (MBW + 1)'(iss_adv);
      n_ciss_r <= n_ciss_r + (MBW + 1)'(seg_acc) - (MBW + 1)'(c_adv);
    end
  end

  // ------------------------------------------------------------ output
  // The head buffer is complete when both issue pointers passed it and every read
  // returned.
  assign o_mseg_valid = (cnt_r != '0) && (n_iss_r < cnt_r) && (n_ciss_r < cnt_r) &&
      (mb_got_r[head_r] == mb_ni_r[head_r] + mb_nc_r[head_r]);
  assign o_mseg = mb_seg_r[head_r];
  assign o_mseg_hdr = mb_hdr_r[head_r];
  assign o_mseg_hpois = mb_hp_r[head_r];
  assign o_mseg_col = mb_col_r[head_r];
  assign o_mseg_cpois = mb_cp_r[head_r];
  assign o_mseg_hoff = mb_hoff_r[head_r];
  assign o_mseg_coff = mb_coff_r[head_r];
  assign o_mseg_sc = mb_sc_r[head_r];
  assign o_mseg_scp = mb_scp_r[head_r];

  // Parity of the head buffer when the tile decoder uses it: the descriptor and every
  // word the segment reads (words beyond its counts hold nothing of it).
  always_comb begin
    logic bad;
    bad = (^{mb_seg_r[head_r], mb_hw0_r[head_r], mb_cw0_r[head_r], mb_nh_r[head_r],
             mb_nc_r[head_r], mb_hoff_r[head_r], mb_coff_r[head_r], mb_ni_r[head_r],
             mb_sw_r[head_r], mb_ssub_r[head_r]}) != mb_dpar_r[head_r];
    if (mb_seg_r[head_r].gend &&
        ((^{mb_sc_r[head_r], mb_scp_r[head_r]}) != mb_spar_r[head_r])) begin
      bad = 1'b1;
    end
    for (int w = 0; w < HW; w++) begin
      if (NWW'(w) < mb_nh_r[head_r] &&
          ((^{mb_hdr_r[head_r][w], mb_hp_r[head_r][w]}) != mb_hpar_r[head_r][w])) begin
        bad = 1'b1;
      end
    end
    for (int w = 0; w < CW; w++) begin
      if (NWW'(w) < mb_nc_r[head_r] &&
          ((^{mb_col_r[head_r][w], mb_cp_r[head_r][w]}) != mb_cpar_r[head_r][w])) begin
        bad = 1'b1;
      end
    end
    o_perr_meta = i_mseg_use && o_mseg_valid && bad;
  end

  assign o_idle = (cnt_r == '0) && (out_r == '0) && (cout_r == '0);

  // ------------------------------------------------------------ parameter checks
  if (HW + CW + 1 >= (1 << NWW)) begin : g_words_check
    $error("ri_wsd_meta: metadata words per segment exceed the word index");
  end
  if (NMB != (1 << MBW)) begin : g_nmb_check
    $error("ri_wsd_meta: buffer count and buffer index disagree");
  end
  if (WBY < 8) begin : g_word_check
    $error("ri_wsd_meta: scratchpad word below 64 bits");
  end

`ifndef SYNTHESIS
  a_tag_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_keep |-> tagq_valid)
  else $error("ri_wsd_meta: response without an outstanding read");
  a_words_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_acc |->
      (32'(nh_nxt) <= HW && 32'(nc_nxt) <= CW))
  else $error("ri_wsd_meta: segment needs more metadata words than a buffer holds");
  a_out_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(out_r) <= 2 * TAGQ)
  else $error("ri_wsd_meta: outstanding read count out of range");
  a_cout_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      32'(cout_r) <= TAGQ && 32'(c_nrsp) <= 32'(cout_r))
  else $error("ri_wsd_meta: column read count out of range");
  a_col_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_col_valid && !i_col_ready) |=> (o_col_valid && $stable(
      o_col_addr
  ) && $stable(
      o_col_tag
  )))
  else $error("ri_wsd_meta: column request withdrawn or changed");
  a_col_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!crsp_keep[0] || i_col_rsp_tag[0].widx < mb_nc_r[i_col_rsp_tag[0].slot]) &&
      (!crsp_keep[1] || i_col_rsp_tag[1].widx < mb_nc_r[i_col_rsp_tag[1].slot]))
  else $error("ri_wsd_meta: column word outside its buffer");
  a_col_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (crsp_keep == 2'b11) |->
      (i_col_rsp_tag[0] != i_col_rsp_tag[1]))
  else $error("ri_wsd_meta: two column responses for one word");
  a_sc_of_gend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rsp_seg && tagq_out.sc) |-> mb_seg_r[tagq_out.slot].gend)
  else $error("ri_wsd_meta: scale word for a segment that ends no group");
  a_hdr_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rsp_seg && !tagq_out.sc) |-> tagq_out.widx < mb_nh_r[tagq_out.slot])
  else $error("ri_wsd_meta: header word outside its buffer");
`endif

endmodule
