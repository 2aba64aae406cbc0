// ri_vpp_pool: pooling reader of the post-processor. For a pool job (vpp_job_t.pool) it
// reads the input tensor through the post-processor's scratchpad read port and produces,
// entry after entry, the values of channels ch0 + 4e .. ch0 + 4e + 3 for the pixels of
// the job (numerics chapter, Pooling): INT32 sum or sign-extended maximum for INT8,
// binary32 fadd sum or bf2f of the maximum for BF16. Per cycle it issues one element
// group (four channels of one pixel at one window position; two reads when the group
// straddles a word), pixel after pixel, then the next window position; a group of fewer
// than ACC_GAP pixels is padded with idle slots so that an accumulator is updated at most
// once every ACC_GAP cycles (the FP32 adder has a two-cycle latency). Padding positions
// issue no read: average pooling adds pad_value, maximum pooling skips them. The slot
// sequence computes each slot's read one cycle ahead into an issue register, so the read
// request (o_rd_valid, o_rd_addr) comes from registers; the sequence advances when the
// issue register is empty or its slot goes, one slot per cycle.
// Entries alternate between two accumulator banks, so one entry is computed while the
// previous one waits for i_ent_ready. Timing: read responses come SPM_RD_LAT cycles after
// acceptance, without back-pressure (every slot of the pipeline is always accepted); an
// entry is offered ACC_TAIL cycles after its last slot. Handshakes: i_start pulse with
// i_job; o_rd_valid/i_rd_ready (request held until accepted); o_ent_valid/i_ent_ready.
// i_flush drops the job; responses of reads issued before it are dropped by position.
module ri_vpp_pool
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned L = CFG.NUM_LANES,
    localparam int unsigned R = ACC_ROWS,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NBY = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA = spm_waddr_w(CFG)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_flush,          // abort: drop the job
    // layer and job
    /* verilator lint_off UNUSEDSIGNAL */  // the compute-only fields of the layer
    input  layer_t                           i_layer,          // pool command fields
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             i_start,          // job accepted (pulse)
    input  vpp_job_t                         i_job,            // job, with i_start
    // values, one entry at a time
    output logic                             o_ent_valid,
    input  logic                             i_ent_ready,
    output logic     [   R-1:0][L-1:0][31:0] o_ent_data,
    output logic     [   R-1:0][L-1:0]       o_ent_poison,
    // scratchpad reads through the post-processor's read port
    output logic                             o_rd_valid,
    input  logic                             i_rd_ready,
    output logic     [  WA-1:0]              o_rd_addr,
    input  logic                             i_rd_rsp_valid,
    input  logic     [  WB-1:0]              i_rd_rsp_data,
    input  logic     [NSUB-1:0]              i_rd_rsp_poison,
    output logic                             o_rsp_mine,       // a response of this reader
    // status
    output logic                             o_idle
);

  // ---------------------------------------------------------------- constants
  localparam int unsigned PW = 5;  // pixel counter (0..L-1, and ACC_GAP)
  localparam int unsigned PIW = clog2(L);  // pixel index of the per-pixel arrays
  localparam int unsigned ACC_GAP = 3;  // cycles between updates of one accumulator
  localparam int unsigned XLAT = SPM_RD_LAT + 1;  // issue to accumulate (extract stage)
  localparam int unsigned ACC_TAIL = 3;  // accumulate stage to entry complete
  localparam int unsigned OFFW = clog2(NBY);  // byte offset in a word
  localparam int unsigned GRP_BITS = 64;  // element group: 4 x INT8 or 4 x BF16
  localparam int unsigned CW = 16;  // window and pixel coordinates
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_SETUP = 2'd1,
    ST_RUN   = 2'd2,
    ST_DONE  = 2'd3
  } state_e;

  // One slot of the issue sequence, carried beside the read to the accumulate stage.
  typedef struct packed {
    logic            valid;  // a read, a padding element or an entry marker
    logic            upd;    // update the accumulator with the slot's elements
    logic            pad;    // padding element: no read, value pad_value
    logic            hold;   // first read of a straddling group: keep the word
    logic [OFFW-1:0] off;    // byte offset of the group in its first word
    logic [PW-1:0]   pix;    // pixel of the job
    logic            bank;   // accumulator bank of the entry
    logic            last;   // last slot of the entry
  } slot_t;

  // ---------------------------------------------------------------- parameter checks
  if (L > (1 << (PW - 1))) begin : g_bad_lanes
    $error("ri_vpp_pool: NUM_LANES above the pixel counter width");
  end
  if (NBY < 8) begin : g_bad_word
    $error("ri_vpp_pool: a scratchpad word must hold an element group of 8 bytes");
  end

  // ---------------------------------------------------------------- layer decode
  // The element type and the pooling kind steer the accumulate datapath, so they are
  // registered: no input reaches it in the same cycle. The layer is loaded at least one
  // cycle before the first job of its command is offered (interfaces chapter, layer_t),
  // so the registered copies hold from the start of every job (asserted).
  logic          is_bf16;
  logic          is_max;
  logic          is_bf16_r;
  logic          is_max_r;
  logic          is_gavg_r;
  logic [  15:0] in_h_r;
  logic [  15:0] in_w_r;
  logic [CW-1:0] win_h_r;
  logic [CW-1:0] win_w_r;
  logic          is_gavg;
  logic [CW-1:0] win_h;
  logic [CW-1:0] win_w;
  logic [   1:0] stride;
  logic [   2:0] pad_top;
  logic [   2:0] pad_left;
  logic [   3:0] grp_bytes;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      is_bf16_r <= 1'b0;
      is_max_r  <= 1'b0;
    end else begin
      is_bf16_r <= (i_layer.dtype == DT_BF16);
      is_max_r  <= (i_layer.mode == POOL_MAX);
    end
  end

  // Plane bounds and window size feed the read decision (o_rd_valid) of the same cycle:
  // registered copies keep the layer input off the read request path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      is_gavg_r <= 1'b0;
      in_h_r    <= '0;
      in_w_r    <= '0;
      win_h_r   <= '0;
      win_w_r   <= '0;
    end else begin
      is_gavg_r <= (i_layer.mode == POOL_GAVG);
      in_h_r    <= i_layer.in_h;
      in_w_r    <= i_layer.in_w;
      win_h_r   <= (i_layer.mode == POOL_GAVG) ? CW'(i_layer.in_h) : CW'(i_layer.kh);
      win_w_r   <= (i_layer.mode == POOL_GAVG) ? CW'(i_layer.in_w) : CW'(i_layer.kw);
    end
  end

  always_comb begin
    is_bf16   = is_bf16_r;
    is_max    = is_max_r;
    is_gavg   = is_gavg_r;
    win_h     = win_h_r;
    win_w     = win_w_r;
    stride    = is_gavg ? 2'd1 : i_layer.stride;
    pad_top   = is_gavg ? 3'd0 : i_layer.pad_top;
    pad_left  = is_gavg ? 3'd0 : i_layer.pad_left;
    grp_bytes = is_bf16 ? 4'd8 : 4'd4;
  end

  // ---------------------------------------------------------------- state
  state_e                   state_r;
  state_e                   state_nxt;
  /* verilator lint_off UNUSEDSIGNAL */  // oy0 and ox0 are used at the start only
  vpp_job_t                 job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       7:0] ent_r;  // entry being issued
  logic        [    CW-1:0] ky_r;
  logic        [    CW-1:0] kx_r;
  logic        [    PW-1:0] pix_r;  // slot within the pixel loop
  logic        [SPM_AW-1:0] woff_r;  // ky*in_row_pitch + kx*in_pix_pitch
  logic        [SPM_AW-1:0] wrow_r;  // ky*in_row_pitch
  logic        [SPM_AW-1:0] choff_r;  // byte offset of channel ch0 + 4e
  logic        [       1:0] bank_busy_r;  // bank holds an entry being computed or offered
  logic                     obank_r;  // bank offered next at the output

  // per-pixel setup: window origin and base address, one pixel per cycle
  logic        [    PW-1:0] su_pix_r;
  logic        [    CW-1:0] su_oy_r;
  logic        [    CW-1:0] su_ox_r;
  logic                     su_done_r;
  logic signed [      CW:0] iy0_r                                                         [L];
  logic signed [      CW:0] ix0_r                                                         [L];
  logic        [SPM_AW-1:0] base_r                                                        [L];

  logic                     run_slot;  // the RUN state offers a slot this cycle
  logic                     slot_go;  // the slot moves into the issue register
  logic                     bank_free;  // the entry's bank may start
  logic                     ent_open_r;  // the entry has claimed (cleared) its bank
  logic                     claim;  // claim the entry's bank this cycle
  logic                     iss_adv;  // the issue register takes a slot this cycle
  logic                     pix_live;  // slot is a pixel of the job
  logic                     in_plane;  // the position lies in_plane the input
  logic                     need_rd;  // the slot reads
  logic                     straddle;  // the group spans two words
  logic        [SPM_AW-1:0] gaddr;  // byte address of the group
  logic        [    PW-1:0] np_pad;  // pixel loop length
  logic                     last_pix;
  logic                     last_kx;
  logic                     last_ky;
  logic                     last_ent;
  slot_t                    slot_nxt;

  // ---------------------------------------------------------------- setup
  // Pixel p of the job is the p-th pixel in raster order from (oy0, ox0), wrapping at
  // out_w; its window origin is (oy*stride - pad_top, ox*stride - pad_left) and its base
  // address in_base + origin_y*in_row_pitch + origin_x*in_pix_pitch. One pixel per cycle:
  // origin (stage 1), the two products (stage 2), the sum (stage 3).
  localparam int unsigned MW = SPM_AW + CW + 2;  // product width
  logic signed [   CW:0] su_iy0;
  logic signed [   CW:0] su_ix0;
  logic                  su_v1_r;
  logic                  su_v2_r;
  logic        [PIW-1:0] su_p1_r;
  logic        [PIW-1:0] su_p2_r;
  logic signed [   CW:0] su_iy1_r;
  logic signed [   CW:0] su_ix1_r;
  /* verilator lint_off UNUSEDSIGNAL */  // addresses wrap at SPM_AW bits
  logic signed [ MW-1:0] su_my2_r;
  logic signed [ MW-1:0] su_mx2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  su_last_r;

  always_comb begin
    su_iy0 = $signed({1'b0, (stride == 2'd2) ? {su_oy_r[CW-2:0], 1'b0} : su_oy_r}) -
        $signed({{(CW - 2) {1'b0}}, pad_top});
    su_ix0 = $signed({1'b0, (stride == 2'd2) ? {su_ox_r[CW-2:0], 1'b0} : su_ox_r}) -
        $signed({{(CW - 2) {1'b0}}, pad_left});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      su_v1_r <= 1'b0;
      su_v2_r <= 1'b0;
    end else begin
      su_v1_r <= (state_r == ST_SETUP) && !su_last_r;
      su_v2_r <= su_v1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    su_p1_r  <= su_pix_r[PIW-1:0];
    su_iy1_r <= su_iy0;
    su_ix1_r <= su_ix0;
    su_p2_r  <= su_p1_r;
    su_my2_r <= MW'(su_iy1_r * $signed({1'b0, i_layer.in_row_pitch}));
    su_mx2_r <= MW'(su_ix1_r * $signed({1'b0, i_layer.in_pix_pitch}));
    if (su_v1_r) begin
      iy0_r[su_p1_r] <= su_iy1_r;
      ix0_r[su_p1_r] <= su_ix1_r;
    end
    if (su_v2_r) begin
      base_r[su_p2_r] <= i_layer.in_base + SPM_AW'(su_my2_r) + SPM_AW'(su_mx2_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      su_pix_r  <= '0;
      su_oy_r   <= '0;
      su_ox_r   <= '0;
      su_last_r <= 1'b0;
      su_done_r <= 1'b0;
    end else if (i_start) begin
      su_pix_r  <= '0;
      su_oy_r   <= i_job.oy0;
      su_ox_r   <= i_job.ox0;
      su_last_r <= 1'b0;
      su_done_r <= 1'b0;
    end else if (state_r == ST_SETUP) begin
      su_done_r <= su_last_r && !su_v1_r && !su_v2_r;
      if (!su_last_r) begin
        su_pix_r  <= su_pix_r + PW'(1);
        su_last_r <= (su_pix_r == PW'(L - 1));
        if (su_ox_r == i_layer.out_w - 16'd1) begin
          su_ox_r <= '0;
          su_oy_r <= su_oy_r + 16'd1;
        end else begin
          su_ox_r <= su_ox_r + 16'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- issue sequence
  always_comb begin
    np_pad = (job_r.npix < 5'(ACC_GAP)) ? PW'(ACC_GAP) : PW'(job_r.npix);
    pix_live = (pix_r < PW'(job_r.npix));
    in_plane = ($signed(iy0_r[pix_r[PIW-1:0]]) + $signed({1'b0, ky_r}) >= 0) &&
        ($signed(iy0_r[pix_r[PIW-1:0]]) + $signed({1'b0, ky_r}) < $signed({1'b0, in_h_r})) &&
        ($signed(ix0_r[pix_r[PIW-1:0]]) + $signed({1'b0, kx_r}) >= 0) &&
        ($signed(ix0_r[pix_r[PIW-1:0]]) + $signed({1'b0, kx_r}) < $signed({1'b0, in_w_r}));
    need_rd = pix_live && in_plane;
    gaddr = base_r[pix_r[PIW-1:0]] + woff_r + choff_r;
    straddle = ({1'b0, gaddr[OFFW-1:0]} + (OFFW + 1)'(grp_bytes)) > (OFFW + 1)'(NBY);
    last_pix = (pix_r == np_pad - PW'(1));
    last_kx = (kx_r == win_w - CW'(1));
    last_ky = (ky_r == win_h - CW'(1));
    last_ent = (ent_r == job_r.nent - 8'd1);
    bank_free = !bank_busy_r[ent_r[0]];
    claim = (state_r == ST_RUN) && !ent_open_r && bank_free;
    run_slot = (state_r == ST_RUN) && ent_open_r;
    slot_go = run_slot && iss_adv;
  end

  // An entry first claims its bank (one cycle: the bank is cleared), then issues.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      ent_open_r <= 1'b0;
    end else if (claim) begin
      ent_open_r <= 1'b1;
    end else if (slot_go && last_pix && last_kx && last_ky) begin
      ent_open_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- issue register
  // The slot the sequence produced last, with its read: valid, whether it reads, the word
  // address (the second word's once the first of a straddling group was accepted), and
  // what the slot delay line needs. It goes when its (last) read is accepted, or at once
  // when it does not read.
  logic            iv_r;  // the issue register holds a slot
  logic            inrd_r;  // the slot reads
  logic [  WA-1:0] iaddr_r;  // word address of its next read
  logic            ihalf_r;  // first word of a straddling group accepted
  logic            istrad_r;  // the group spans two words
  logic [OFFW-1:0] ioff_r;
  logic [  PW-1:0] ipix_r;
  logic            ilive_r;  // a pixel of the job
  logic            ibank_r;
  logic            ilast_r;  // last slot of its entry
  logic            iss_go;  // the issued slot goes this cycle
  logic            iss_first;  // the first word of a straddling group is accepted

  assign iss_go    = iv_r && (!inrd_r || (i_rd_ready && (ihalf_r || !istrad_r)));
  assign iss_first = iv_r && inrd_r && istrad_r && !ihalf_r && i_rd_ready;
  assign iss_adv   = !iv_r || iss_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      iv_r    <= 1'b0;
      ihalf_r <= 1'b0;
    end else if (slot_go) begin
      iv_r    <= 1'b1;
      ihalf_r <= 1'b0;
    end else if (iss_go) begin
      iv_r    <= 1'b0;
      ihalf_r <= 1'b0;
    end else if (iss_first) begin
      ihalf_r <= 1'b1;  // the second word follows
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_go) begin
      inrd_r   <= need_rd;
      iaddr_r  <= WA'(gaddr >> OFFW);
      istrad_r <= straddle;
      ioff_r   <= gaddr[OFFW-1:0];
      ipix_r   <= pix_r;
      ilive_r  <= pix_live;
      ibank_r  <= ent_r[0];
      ilast_r  <= last_pix && last_kx && last_ky;
    end else if (iss_first) begin
      iaddr_r <= iaddr_r + WA'(1);
    end
  end

  always_comb begin
    o_rd_valid = iv_r && inrd_r;
    o_rd_addr  = iaddr_r;
  end

  always_comb begin
    slot_nxt       = '0;
    slot_nxt.hold  = inrd_r && istrad_r && !ihalf_r;
    // a read updates when its (last) word is accepted; a padding position of an average
    slot_nxt.upd   = iv_r && ilive_r && (inrd_r ? (i_rd_ready && !slot_nxt.hold) : !is_max);
    slot_nxt.pad   = !inrd_r;
    slot_nxt.off   = ioff_r;
    slot_nxt.pix   = ipix_r;
    slot_nxt.bank  = ibank_r;
    slot_nxt.last  = iss_go && ilast_r;
    slot_nxt.valid = slot_nxt.upd || slot_nxt.last || (slot_nxt.hold && i_rd_ready && iv_r);
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:  if (i_start) state_nxt = ST_SETUP;
      ST_SETUP: if (su_done_r) state_nxt = ST_RUN;
      ST_RUN:   if (slot_go && last_pix && last_kx && last_ky && last_ent) state_nxt = ST_DONE;
      ST_DONE:  if (bank_busy_r == 2'b00) state_nxt = ST_IDLE;
      default:  state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
      ent_r   <= '0;
      ky_r    <= '0;
      kx_r    <= '0;
      pix_r   <= '0;
      woff_r  <= '0;
      wrow_r  <= '0;
      choff_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (i_start) begin
        ent_r   <= '0;
        ky_r    <= '0;
        kx_r    <= '0;
        pix_r   <= '0;
        woff_r  <= '0;
        wrow_r  <= '0;
        choff_r <= is_bf16 ? SPM_AW'({i_job.ch0, 1'b0}) : SPM_AW'(i_job.ch0);
      end else if (slot_go) begin
        if (!last_pix) begin
          pix_r <= pix_r + PW'(1);
        end else begin
          pix_r <= '0;
          if (!last_kx) begin
            kx_r   <= kx_r + CW'(1);
            woff_r <= woff_r + SPM_AW'(i_layer.in_pix_pitch);
          end else if (!last_ky) begin
            kx_r   <= '0;
            ky_r   <= ky_r + CW'(1);
            wrow_r <= wrow_r + i_layer.in_row_pitch;
            woff_r <= wrow_r + i_layer.in_row_pitch;
          end else begin
            kx_r    <= '0;
            ky_r    <= '0;
            wrow_r  <= '0;
            woff_r  <= '0;
            ent_r   <= ent_r + 8'd1;
            choff_r <= choff_r + (is_bf16 ? SPM_AW'(8) : SPM_AW'(4));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) job_r <= i_job;
  end

  // ---------------------------------------------------------------- slot delay line
  // slot_q[k] describes the slot issued k + 1 cycles ago; a read's response arrives with
  // slot_q[SPM_RD_LAT - 1]. rd_q tracks every accepted read, flushed or not, for o_idle.
  slot_t [      XLAT-1:0] slot_q;
  logic  [SPM_RD_LAT-1:0] rd_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      slot_q <= '0;
    end else begin
      slot_q <= {slot_q[XLAT-2:0], slot_nxt};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_q <= '0;
    end else begin
      rd_q <= {rd_q[SPM_RD_LAT-2:0], o_rd_valid && i_rd_ready};
    end
  end

  // ---------------------------------------------------------------- extract stage
  // The response of a slot's (last) read arrives with slot_q[SPM_RD_LAT-1]; a straddling
  // group's first word was kept one cycle earlier. The group's eight bytes are taken at
  // its byte offset from {second word, first word} and registered.
  slot_t                rs;
  logic  [      WB-1:0] hold_data_r;
  logic  [    NSUB-1:0] hold_pois_r;
  logic  [    2*WB-1:0] win;
  logic  [   2*NBY-1:0] win_bpois;
  logic  [GRP_BITS-1:0] grp_nxt;
  logic  [         7:0] grp_bpois_nxt;
  logic  [GRP_BITS-1:0] grp_r;
  logic  [         7:0] grp_bpois_r;
  slot_t                xs_r;
  logic                 held_r;  // the first word of a straddling group is kept

  always_comb begin
    rs = slot_q[SPM_RD_LAT-1];
  end

  always_ff @(posedge i_clk) begin
    if (rs.valid && rs.hold) begin
      hold_data_r <= i_rd_rsp_data;
      hold_pois_r <= i_rd_rsp_poison;
    end
  end

  // The second read of a straddling group is the next read after its first: the slot
  // does not advance between them, so nothing else is issued in between.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_r <= 1'b0;
    end else if (rs.valid && rs.hold) begin
      held_r <= 1'b1;
    end else if (rs.valid && !rs.pad) begin
      held_r <= 1'b0;
    end
  end

  always_comb begin
    // a straddling group: the first word was kept; a single-word group: the response
    if (held_r) begin
      win = {i_rd_rsp_data, hold_data_r};
      for (int b = 0; b < NBY; b++) begin
        win_bpois[b]     = hold_pois_r[b/8];
        win_bpois[NBY+b] = i_rd_rsp_poison[b/8];
      end
    end else begin
      win = {{WB{1'b0}}, i_rd_rsp_data};
      for (int b = 0; b < NBY; b++) begin
        win_bpois[b]     = i_rd_rsp_poison[b/8];
        win_bpois[NBY+b] = 1'b0;
      end
    end
    grp_nxt       = win[{1'b0, rs.off, 3'b000}+:GRP_BITS];
    grp_bpois_nxt = win_bpois[{1'b0, rs.off}+:8];
    if (rs.pad) begin
      grp_nxt       = is_bf16 ? {4{i_layer.pad_value}} : {8{i_layer.pad_value[7:0]}};
      grp_bpois_nxt = '0;
    end
  end

  // The extract register takes the slot in the cycle its (last) word is there: a hold
  // slot only parks its word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      xs_r <= '0;
    end else begin
      xs_r       <= rs;
      xs_r.valid <= rs.valid && !rs.hold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rs.upd) begin
      grp_r       <= grp_nxt;
      grp_bpois_r <= grp_bpois_nxt;
    end
  end

  // ---------------------------------------------------------------- accumulate stage
  // acc_r[bank][row][pixel]; seen_r marks a maximum that has its first element. BF16 sums
  // go through a two-stage fadd per row; the write-back lands ACC_GAP - 1 cycles later.
  logic [31:0] acc_r[2][R][L];
  logic pois_r[2][R][L];
  logic seen_r[2][R][L];
  logic nan_r[2][R][L];
  logic [1:0] clr_bank;
  logic [R-1:0][31:0] elem;  // element of each row, widened
  logic [R-1:0] elem_pois;
  logic [R-1:0][31:0] cur;  // accumulator read for the slot
  logic [R-1:0][31:0] fsum;  // fadd result, two cycles later
  slot_t fs_q[2];  // slot of the fadd in flight

  always_comb begin
    clr_bank = '0;
    if (claim) clr_bank[ent_r[0]] = 1'b1;
  end

  always_comb begin
    for (int r = 0; r < R; r++) begin
      if (is_bf16) begin
        // bf2f: exact; subnormal inputs flushed to zero of their sign
        elem[r] = (grp_r[16*r+7+:8] == 8'h00) ? {grp_r[16*r+15], 31'h0} : {grp_r[16*r+:16], 16'h0};
        elem_pois[r] = grp_bpois_r[2*r] || grp_bpois_r[2*r+1];
      end else begin
        elem[r]      = {{24{grp_r[8*r+7]}}, grp_r[8*r+:8]};
        elem_pois[r] = grp_bpois_r[r];
      end
      cur[r] = acc_r[xs_r.bank][r][xs_r.pix[PIW-1:0]];
    end
  end

  for (genvar r = 0; r < R; r++) begin : g_fadd
    ri_fp32_add #(
        .STAGES(2)
    ) u_fadd (
        .i_clk(i_clk),
        .i_en (1'b1),
        .i_a  (cur[r]),
        .i_b  (elem[r]),
        .o_sum(fsum[r])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fs_q[0] <= '0;
      fs_q[1] <= '0;
    end else begin
      fs_q[0] <= xs_r;
      fs_q[1] <= fs_q[0];
    end
  end

  // BF16 maximum by value: any NaN gives NaN; +0 above -0 (the order of the keys).
  function automatic logic [15:0] key16(input logic [15:0] x);
    return x[15] ? ~x : {1'b1, x[14:0]};
  endfunction

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (clr_bank[b]) begin
        for (int r = 0; r < R; r++) begin
          for (int p = 0; p < L; p++) begin
            acc_r[b][r][p]  <= '0;
            pois_r[b][r][p] <= 1'b0;
            seen_r[b][r][p] <= 1'b0;
            nan_r[b][r][p]  <= 1'b0;
          end
        end
      end
    end
    // INT8 and BF16 maximum: one cycle
    if (xs_r.upd && !(is_bf16 && !is_max)) begin
      for (int r = 0; r < R; r++) begin
        if (!is_max) begin
          acc_r[xs_r.bank][r][xs_r.pix[PIW-1:0]] <= cur[r] + elem[r];
        end else if (!is_bf16) begin
          if (!seen_r[xs_r.bank][r][xs_r.pix[PIW-1:0]] || ($signed(elem[r]) > $signed(cur[r])))
            acc_r[xs_r.bank][r][xs_r.pix[PIW-1:0]] <= elem[r];
        end else begin
          if (!seen_r[xs_r.bank][r][xs_r.pix[PIW-1:0]] || (key16(
                  elem[r][31:16]
              ) > key16(
                  cur[r][31:16]
              )))
            acc_r[xs_r.bank][r][xs_r.pix[PIW-1:0]] <= elem[r];
          if ((grp_r[16*r+7+:8] == 8'hFF) && (grp_r[16*r+:7] != '0))
            nan_r[xs_r.bank][r][xs_r.pix[PIW-1:0]] <= 1'b1;
        end
        seen_r[xs_r.bank][r][xs_r.pix[PIW-1:0]] <= 1'b1;
        pois_r[xs_r.bank][r][xs_r.pix[PIW-1:0]] <= pois_r[xs_r.bank][r][xs_r.pix[PIW-1:0]]
                                                || elem_pois[r];
      end
    end
    // BF16 sum: the fadd result of the slot two cycles back
    if (fs_q[1].upd && is_bf16 && !is_max) begin
      for (int r = 0; r < R; r++) begin
        acc_r[fs_q[1].bank][r][fs_q[1].pix[PIW-1:0]] <= fsum[r];
      end
    end
    if (xs_r.upd && is_bf16 && !is_max) begin
      for (int r = 0; r < R; r++) begin
        pois_r[xs_r.bank][r][xs_r.pix[PIW-1:0]] <= pois_r[xs_r.bank][r][xs_r.pix[PIW-1:0]]
                                                || elem_pois[r];
      end
    end
  end

  // ---------------------------------------------------------------- entry hand-over
  // The entry is complete ACC_TAIL cycles after its last slot reached the accumulate
  // stage (the BF16 write-back is two cycles behind it).
  logic [ACC_TAIL-1:0] tail_q;
  logic [ACC_TAIL-1:0] tail_bank_q;
  logic [         1:0] full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tail_q      <= '0;
      tail_bank_q <= '0;
    end else begin
      tail_q      <= {tail_q[ACC_TAIL-2:0], xs_r.valid && xs_r.last};
      tail_bank_q <= {tail_bank_q[ACC_TAIL-2:0], xs_r.bank};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      bank_busy_r <= '0;
      full_r      <= '0;
      obank_r     <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (clr_bank[b]) bank_busy_r[b] <= 1'b1;
        if (tail_q[ACC_TAIL-1] && tail_bank_q[ACC_TAIL-1] == b[0]) full_r[b] <= 1'b1;
        if (o_ent_valid && i_ent_ready && obank_r == b[0]) begin
          full_r[b]      <= 1'b0;
          bank_busy_r[b] <= 1'b0;
        end
      end
      if (o_ent_valid && i_ent_ready) obank_r <= ~obank_r;
    end
  end

  always_comb begin
    o_ent_valid = full_r[obank_r];
    for (int r = 0; r < R; r++) begin
      for (int p = 0; p < L; p++) begin
        o_ent_data[r][p]   = (is_bf16 && nan_r[obank_r][r][p]) ? QNAN : acc_r[obank_r][r][p];
        o_ent_poison[r][p] = pois_r[obank_r][r][p];
      end
    end
  end

  always_comb begin
    o_idle     = (state_r == ST_IDLE) && !iv_r && (rd_q == '0) && (full_r == '0);
    o_rsp_mine = rd_q[SPM_RD_LAT-1];
  end

  // ---------------------------------------------------------------- assertions
`ifndef SYNTHESIS
  // A read request is held until accepted.
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_addr
  ));
  // Read responses come exactly SPM_RD_LAT cycles after an accepted read (the port is
  // shared, so responses of other readers come as well).
  a_rsp_lat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_q[SPM_RD_LAT-1] |-> i_rd_rsp_valid);
  // An offered entry stays until taken.
  a_ent_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_ent_valid && !i_ent_ready |=> o_ent_valid);
  // A job starts only when the reader is idle, and only a pool job.
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle && i_job.pool);
  // The registered layer decode matches the layer from the start of every job.
  a_start_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (is_bf16_r == (i_layer.dtype == DT_BF16))
             && (is_max_r == (i_layer.mode == POOL_MAX)) && (in_h_r == i_layer.in_h)
             && (in_w_r == i_layer.in_w));
  a_job_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (i_job.nent != 0) && (i_job.npix != 0) && (i_job.npix <= 5'(L)));
  // An accumulator is never updated in two slots less than ACC_GAP cycles apart.
  a_gap1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    xs_r.upd && fs_q[0].upd |-> (xs_r.pix != fs_q[0].pix) || (xs_r.bank != fs_q[0].bank));
  a_gap2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    xs_r.upd && fs_q[1].upd |-> (xs_r.pix != fs_q[1].pix) || (xs_r.bank != fs_q[1].bank));
  // A bank is cleared only when it holds no entry.
  for (genvar b = 0; b < 2; b++) begin : g_chk_bank
    a_clr_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      clr_bank[b] |-> !bank_busy_r[b]);
  end
`endif

endmodule
