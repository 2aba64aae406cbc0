// ri_vpp_pool: pooling reader of the post-processor. For a pool job (vpp_job_t.pool) it
// reads the input tensor through the post-processor's read port and produces, entry after
// entry, the values of channels ch0 + 4e .. ch0 + 4e + 3 for the pixels of the job
// (numerics chapter, Pooling). The job's entries are taken in groups of blocks, a block
// being one scratchpad word of channels (WORD_BITS/32 entries INT8, WORD_BITS/64 BF16);
// a group is one block, or for a BF16 sum over fewer than ACC_GAP pixels up to NUM_LANES
// / npix blocks interleaved. Per group it issues one slot per cycle: pixels of the job,
// then blocks of the group, inner; window positions (rows, then columns) outer. A slot
// reads one block's channels of one pixel at one position (one word, two when the bytes
// straddle a word) for the accumulators (ri_vpp_pool_acc), so every sum takes its
// elements in window raster order. Padding positions issue no read (pad_value, or skipped
// by a maximum). A BF16 sum group of fewer than ACC_GAP slots per position is padded with
// idle slots: a sum is updated at most once every ACC_GAP cycles (two-cycle fadd).
// Reads: o_rd_valid/o_rd_addr/o_rd_tag come from the issue register; i_rd_ready is the
// arbiter's hand-off to the port register; i_acc/i_acc_tag mark the port's acceptance of
// a read of this reader, whose response follows SPM_RD_LAT cycles later without
// back-pressure; slots without a read follow the reads in order. Handshakes: i_start
// pulse with i_job; o_ent_valid/i_ent_ready. i_flush drops the job. Latency: window
// origins NUM_LANES + 3 cycles after i_start, then one slot per cycle.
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
    localparam int unsigned WA = spm_waddr_w(CFG),
    localparam int unsigned TAG_W = clog2(NBY) + 10  // slot fields carried by a read
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_flush,          // abort: drop the job
    // layer and job
    /* verilator lint_off UNUSEDSIGNAL */  // the compute-only fields of the layer
    input  layer_t                            i_layer,          // pool command fields
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              i_start,          // job accepted (pulse)
    /* verilator lint_off UNUSEDSIGNAL */  // the output base and bank are not used here
    input  vpp_job_t                          i_job,            // job, with i_start
    /* verilator lint_on UNUSEDSIGNAL */
    // values, one entry at a time
    output logic                              o_ent_valid,
    input  logic                              i_ent_ready,
    output logic     [    R-1:0][L-1:0][31:0] o_ent_data,
    output logic     [    R-1:0][L-1:0]       o_ent_poison,
    // scratchpad reads through the post-processor's read port arbiter
    output logic                              o_rd_valid,
    input  logic                              i_rd_ready,       // read handed to the port
    output logic     [   WA-1:0]              o_rd_addr,
    output logic     [TAG_W-1:0]              o_rd_tag,         // slot of the read
    input  logic                              i_acc,            // a read of ours accepted
    input  logic     [TAG_W-1:0]              i_acc_tag,        // ... its slot
    input  logic     [   WB-1:0]              i_rd_rsp_data,
    input  logic     [ NSUB-1:0]              i_rd_rsp_poison,
    output logic                              o_rsp_mine,       // a response of this reader
    // status
    output logic                              o_idle
);

  // ---------------------------------------------------------------- constants
  localparam int unsigned PW = 5;  // pixel counter (0..L-1, and ACC_GAP)
  localparam int unsigned PIW = clog2(L);  // pixel index of the per-pixel arrays
  localparam int unsigned ACC_GAP = 3;  // cycles between updates of one BF16 sum
  localparam int unsigned OFFW = clog2(NBY);  // byte offset in a word
  localparam int unsigned NBE = NBY / 4;  // entries per INT8 block (one word of channels)
  localparam int unsigned EPB = NBE / 2;  // entries per BF16 block
  localparam int unsigned EPB_W = $clog2(EPB);  // log2 of EPB (0 at EPB = 1)
  localparam int unsigned CW = 16;  // window and pixel coordinates

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_SETUP = 2'd1,
    ST_RUN   = 2'd2,
    ST_DONE  = 2'd3
  } state_e;

  // One slot of the issue sequence, carried with its read to the accumulate stage.
  typedef struct packed {
    logic            valid;  // a read, a padding element or a block marker
    logic            upd;    // update the accumulators with the slot's elements
    logic            pad;    // padding element: no read, value pad_value
    logic            hold;   // first read of a straddling block: keep the word
    logic [OFFW-1:0] off;    // byte offset of the block in its first word
    logic [PW-1:0]   pix;    // pixel of the job
    logic            bank;   // accumulator bank of the block
    logic            last;   // last slot of the block
  } slot_t;

  // ---------------------------------------------------------------- parameter checks
  if (L > (1 << (PW - 1))) begin : g_bad_lanes
    $error("ri_vpp_pool: NUM_LANES above the pixel counter width");
  end
  if (NBY < 8 || (NBY & (NBY - 1)) != 0) begin : g_bad_word
    $error("ri_vpp_pool: a scratchpad word must be a power of two of at least 8 bytes");
  end
  if ($bits(slot_t) - 1 != TAG_W) begin : g_bad_tag
    $error("ri_vpp_pool: read tag width does not match the slot fields");
  end

  // ---------------------------------------------------------------- layer decode
  // The element type, the pooling kind, the plane bounds and the window size steer the
  // read decision and the accumulate datapath, so they are registered: no input reaches
  // them in the same cycle. The layer is loaded at least one cycle before the first job
  // of its command is offered and holds until the command's last job is done
  // (interfaces chapter, layer_t), so the registered copies hold for every job
  // (asserted at the start).
  logic          is_bf16;
  logic          is_max;
  logic          is_gavg;
  logic [  15:0] in_h_r;
  logic [  15:0] in_w_r;
  logic [CW-1:0] win_h;
  logic [CW-1:0] win_w;
  logic [   1:0] stride;
  logic [   2:0] pad_top;
  logic [   2:0] pad_left;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      is_bf16 <= 1'b0;
      is_max  <= 1'b0;
      is_gavg <= 1'b0;
      in_h_r  <= '0;
      in_w_r  <= '0;
      win_h   <= '0;
      win_w   <= '0;
    end else begin
      is_bf16 <= (i_layer.dtype == DT_BF16);
      is_max  <= (i_layer.mode == POOL_MAX);
      is_gavg <= (i_layer.mode == POOL_GAVG);
      in_h_r  <= i_layer.in_h;
      in_w_r  <= i_layer.in_w;
      win_h   <= (i_layer.mode == POOL_GAVG) ? CW'(i_layer.in_h) : CW'(i_layer.kh);
      win_w   <= (i_layer.mode == POOL_GAVG) ? CW'(i_layer.in_w) : CW'(i_layer.kw);
    end
  end

  assign stride   = is_gavg ? 2'd1 : i_layer.stride;
  assign pad_top  = is_gavg ? 3'd0 : i_layer.pad_top;
  assign pad_left = is_gavg ? 3'd0 : i_layer.pad_left;

  // ---------------------------------------------------------------- state
  state_e state_r;
  state_e state_nxt;
  logic [4:0] npix_r;  // pixels of the job
  logic [7:0] nent_r;  // entries of the job
  logic [7:0] eb_r;  // first entry of the group being issued
  logic [7:0] gne_r;  // entries of that group
  logic [PW-1:0] grp_r;  // blocks of the group
  logic [PW-1:0] nlive_r;  // live slots per position: blocks x pixels
  logic [OFFW:0] bbytes_r;  // bytes of the group's last block (the others: a word)
  logic [CW-1:0] ky_r;
  logic [CW-1:0] kx_r;
  logic [PW-1:0] pix_r;  // slot within the pixel loop: the slot's accumulator pixel
  logic [PW-1:0] pp_r;  // pixel of the job of the slot
  logic [PW-1:0] pj_r;  // block of the group of the slot
  logic [SPM_AW-1:0] chj_r;  // byte offset of that block's first channel
  logic [SPM_AW-1:0] woff_r;  // ky*in_row_pitch + kx*in_pix_pitch
  logic [SPM_AW-1:0] wrow_r;  // ky*in_row_pitch
  logic [SPM_AW-1:0] choff_r;  // byte offset of the group's first channel
  logic bptr_r;  // bank of the next group
  logic [1:0] bank_busy_r;  // bank holds a group being computed or offered

  // per-pixel window origin and base address (ri_vpp_pool_org)
  logic su_done;
  logic su_first;  // pixel 0's origin is ready; pixel p follows p cycles later
  logic [L-1:0][CW:0] iy0_r;
  logic [L-1:0][CW:0] ix0_r;
  logic [L-1:0][SPM_AW-1:0] base_r;

  logic run_slot;  // the RUN state offers a slot this cycle
  logic slot_go;  // the slot moves into the issue register
  logic blk_open_r;  // the block has claimed (cleared) its bank
  logic claim;  // claim the block's bank this cycle
  logic iss_adv;  // the issue register takes a slot this cycle
  logic pix_live;  // slot is a pixel of the job
  logic in_plane;  // the position lies inside the input
  logic need_rd;  // the slot reads
  logic straddle;  // the block's bytes span two words
  logic [SPM_AW-1:0] gaddr;  // byte address of the block's first element
  logic [PW-1:0] np_pad;  // pixel loop length
  logic last_pix;
  logic last_kx;
  logic last_ky;
  logic last_blk;
  logic blk_end;  // the block's last slot moves this cycle
  logic [7:0] ent_left;  // entries of the job not yet in a group
  logic [7:0] blk_left;  // ... their BF16 blocks
  logic ilv;  // BF16 sum of fewer than ACC_GAP pixels: blocks interleave
  logic [PW-1:0] gmax;  // most blocks a group of interleaved blocks can hold
  logic [PW-1:0] grp;  // blocks of the group that claims
  logic [7:0] bne;  // ... its entries
  logic [7:0] lne;  // ... the entries of its last block
  logic jlast;  // the slot's block is the group's last
  logic signed [CW+1:0] py;  // position of the slot in the input
  logic signed [CW+1:0] px;

  // ---------------------------------------------------------------- setup
  ri_vpp_pool_org #(
      .CFG(CFG)
  ) u_org (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_start    (i_start),
      .i_oy0      (i_job.oy0),
      .i_ox0      (i_job.ox0),
      .i_run      (state_r != ST_IDLE),
      .i_stride   (stride),
      .i_pad_top  (pad_top),
      .i_pad_left (pad_left),
      .i_out_w    (i_layer.out_w),
      .i_row_pitch(i_layer.in_row_pitch),
      .i_pix_pitch(i_layer.in_pix_pitch),
      .i_in_base  (i_layer.in_base),
      .o_done     (su_done),
      .o_first    (su_first),
      .o_iy0      (iy0_r),
      .o_ix0      (ix0_r),
      .o_base     (base_r)
  );

  // ---------------------------------------------------------------- issue sequence
  // Group of the next claim: one block, or for a BF16 sum of fewer than ACC_GAP pixels
  // (global average pooling has one) up to NUM_LANES / npix blocks interleaved, so that
  // the slots of one position update ACC_GAP or more different sums.
  always_comb begin
    ent_left = nent_r - eb_r;
    blk_left = (ent_left + 8'(EPB - 1)) >> EPB_W;
    ilv      = is_bf16 && !is_max && (npix_r < 5'(ACC_GAP));
    gmax     = (npix_r == 5'd1) ? PW'(L) : PW'(L / 2);
    if (!ilv) begin
      grp = PW'(1);
    end else if (blk_left > 8'(gmax)) begin
      grp = gmax;
    end else begin
      grp = PW'(blk_left);
    end
    if (!is_bf16) begin
      bne = (ent_left > 8'(NBE)) ? 8'(NBE) : ent_left;
    end else if (ent_left > (8'(grp) << EPB_W)) begin
      bne = 8'(grp) << EPB_W;
    end else begin
      bne = ent_left;
    end
    lne = bne - (8'(grp - PW'(1)) << EPB_W);
  end

  always_comb begin
    // BF16 sums wait ACC_GAP cycles between updates of one accumulator
    np_pad = (is_bf16 && !is_max && nlive_r < 5'(ACC_GAP)) ? PW'(ACC_GAP) : nlive_r;
    pix_live = (pix_r < nlive_r);
    py = $signed({iy0_r[pp_r[PIW-1:0]][CW], iy0_r[pp_r[PIW-1:0]]}) + $signed({2'b00, ky_r});
    px = $signed({ix0_r[pp_r[PIW-1:0]][CW], ix0_r[pp_r[PIW-1:0]]}) + $signed({2'b00, kx_r});
    in_plane = (py >= 0) && (py < $signed({2'b00, in_h_r})) && (px >= 0) &&
        (px < $signed({2'b00, in_w_r}));
    need_rd = pix_live && in_plane;
    gaddr = base_r[pp_r[PIW-1:0]] + woff_r + chj_r;
    jlast = (pj_r == grp_r - PW'(1));
    straddle = ({1'b0, gaddr[OFFW-1:0]} + (jlast ? bbytes_r : (OFFW + 1)'(NBY))) > (OFFW + 1)'(NBY);
    last_pix = (pix_r == np_pad - PW'(1));
    last_kx = (kx_r == win_w - CW'(1));
    last_ky = (ky_r == win_h - CW'(1));
    last_blk = (9'(eb_r) + 9'(gne_r)) >= 9'(nent_r);
    claim = (state_r == ST_RUN) && !blk_open_r && !bank_busy_r[bptr_r];
    run_slot = (state_r == ST_RUN) && blk_open_r;
    slot_go = run_slot && iss_adv;
    blk_end = slot_go && last_pix && last_kx && last_ky;
  end

  // A block first claims its bank (one cycle: the bank is cleared), then issues.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      blk_open_r <= 1'b0;
    end else if (claim) begin
      blk_open_r <= 1'b1;
    end else if (blk_end) begin
      blk_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (claim) begin
      bbytes_r <= is_bf16 ? (OFFW + 1)'({lne, 3'b000}) : (OFFW + 1)'({lne, 2'b00});
      gne_r    <= bne;
      grp_r    <= grp;
      if (!ilv) begin
        nlive_r <= npix_r;
      end else begin
        nlive_r <= (npix_r == 5'd1) ? grp : {grp[PW-2:0], 1'b0};
      end
    end
  end

  // ---------------------------------------------------------------- issue register
  // The slot the sequence produced last, with its read: whether it reads, the word
  // address (the second word's once the first of a straddling block was handed off), and
  // the fields its read carries. A read slot goes when its (last) read is handed to the
  // port register; a slot without a read goes when no read of this reader waits there,
  // so that every slot reaches the accumulate stage in order, one per cycle at most.
  logic             iv_r;  // the issue register holds a slot
  logic             inrd_r;  // the slot reads
  logic  [  WA-1:0] iaddr_r;  // word address of its next read
  logic             ihalf_r;  // first word of a straddling block handed off
  logic             istrad_r;  // the block spans two words
  logic  [OFFW-1:0] ioff_r;
  logic  [  PW-1:0] ipix_r;
  logic             ilive_r;  // a pixel of the job
  logic             ibank_r;
  logic             ilast_r;  // last slot of its block
  logic             handoff;  // a read moves into the port register
  logic             iss_go;  // the issued slot goes this cycle
  logic             iss_first;  // the first word of a straddling block is handed off
  logic             in_port_r;  // a read of this reader waits in the port register
  /* verilator lint_off UNUSEDSIGNAL */  // its valid bit is implied by the read
  slot_t            rd_slot;  // slot fields of the offered read
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t            pad_slot;  // a slot without a read entering the accumulate path

  assign handoff   = o_rd_valid && i_rd_ready;
  assign iss_go    = iv_r && (inrd_r ? (handoff && (ihalf_r || !istrad_r)) : !in_port_r);
  assign iss_first = handoff && istrad_r && !ihalf_r;
  assign iss_adv   = !iv_r || iss_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      iv_r      <= 1'b0;
      ihalf_r   <= 1'b0;
      in_port_r <= 1'b0;
    end else begin
      in_port_r <= (in_port_r && !i_acc) || handoff;
      if (slot_go) begin
        iv_r    <= 1'b1;
        ihalf_r <= 1'b0;
      end else if (iss_go) begin
        iv_r    <= 1'b0;
        ihalf_r <= 1'b0;
      end else if (iss_first) begin
        ihalf_r <= 1'b1;  // the second word follows
      end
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
      ibank_r  <= !bptr_r;  // the bank the block claimed
      ilast_r  <= last_pix && last_kx && last_ky;
    end else if (iss_first) begin
      iaddr_r <= iaddr_r + WA'(1);
    end
  end

  always_comb begin
    rd_slot        = '0;
    rd_slot.hold   = istrad_r && !ihalf_r;
    rd_slot.upd    = ilive_r && !rd_slot.hold;
    rd_slot.off    = ioff_r;
    rd_slot.pix    = ipix_r;
    rd_slot.bank   = ibank_r;
    rd_slot.last   = ilast_r && !rd_slot.hold;
    rd_slot.valid  = 1'b1;
    pad_slot       = '0;
    pad_slot.upd   = ilive_r && !is_max;  // an average adds pad_value at padding positions
    pad_slot.pad   = 1'b1;
    pad_slot.off   = ioff_r;
    pad_slot.pix   = ipix_r;
    pad_slot.bank  = ibank_r;
    pad_slot.last  = ilast_r;
    pad_slot.valid = pad_slot.upd || pad_slot.last;
  end

  assign o_rd_valid = iv_r && inrd_r;
  assign o_rd_addr  = iaddr_r;
  assign o_rd_tag   = rd_slot[TAG_W-1:0];

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:  if (i_start) state_nxt = ST_SETUP;
      // The first slot (pixel 0) follows the claim; pixel p's slot comes p cycles or
      // more after pixel 0's, when its origin is written.
      ST_SETUP: if (su_first) state_nxt = ST_RUN;
      ST_RUN:   if (blk_end && last_blk) state_nxt = ST_DONE;
      ST_DONE:  if (bank_busy_r == 2'b00 && !iv_r && su_done) state_nxt = ST_IDLE;
      default:  state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
      eb_r    <= '0;
      ky_r    <= '0;
      kx_r    <= '0;
      pix_r   <= '0;
      woff_r  <= '0;
      wrow_r  <= '0;
      choff_r <= '0;
      bptr_r  <= 1'b0;
      pp_r    <= '0;
      pj_r    <= '0;
      chj_r   <= '0;
    end else begin
      state_r <= state_nxt;
      if (claim) begin
        bptr_r <= !bptr_r;
      end
      if (i_start) begin
        eb_r    <= '0;
        ky_r    <= '0;
        kx_r    <= '0;
        pix_r   <= '0;
        woff_r  <= '0;
        wrow_r  <= '0;
        choff_r <= is_bf16 ? SPM_AW'({i_job.ch0, 1'b0}) : SPM_AW'(i_job.ch0);
        chj_r   <= is_bf16 ? SPM_AW'({i_job.ch0, 1'b0}) : SPM_AW'(i_job.ch0);
        bptr_r  <= 1'b0;
        pp_r    <= '0;
        pj_r    <= '0;
      end else if (slot_go) begin
        if (!last_pix) begin
          // pixels of the job inner, blocks of the group outer
          pix_r <= pix_r + PW'(1);
          if (pp_r == npix_r - 5'd1) begin
            pp_r  <= '0;
            pj_r  <= pj_r + PW'(1);
            chj_r <= chj_r + SPM_AW'(NBY);
          end else begin
            pp_r <= pp_r + PW'(1);
          end
        end else begin
          pix_r <= '0;
          pp_r  <= '0;
          pj_r  <= '0;
          chj_r <= choff_r;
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
            eb_r    <= eb_r + gne_r;
            // a block is one word of channels
            choff_r <= choff_r + (SPM_AW'(grp_r) << OFFW);
            chj_r   <= choff_r + (SPM_AW'(grp_r) << OFFW);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      npix_r <= i_job.npix;
      nent_r <= i_job.nent;
    end
  end

  // ---------------------------------------------------------------- slot delay line
  // Every slot enters once, in order: a read slot in the cycle the port accepts its read
  // (its fields come back as i_acc_tag), a slot without a read when it goes. slot_q[k] is
  // the slot that entered k + 1 cycles ago; a read's response arrives with
  // slot_q[SPM_RD_LAT - 1]. rd_q tracks every accepted read, flushed or not, for o_idle.
  slot_t                  slot_in;
  slot_t [SPM_RD_LAT-1:0] slot_q;
  logic  [SPM_RD_LAT-1:0] rd_q;

  always_comb begin
    slot_in = '0;
    if (i_acc) begin
      slot_in = slot_t'({1'b1, i_acc_tag});
    end else if (iv_r && !inrd_r && !in_port_r) begin
      slot_in = pad_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      slot_q <= '0;
    end else begin
      slot_q <= {slot_q[SPM_RD_LAT-2:0], slot_in};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_q <= '0;
    end else begin
      rd_q <= {rd_q[SPM_RD_LAT-2:0], i_acc};
    end
  end

  // ---------------------------------------------------------------- accumulators
  slot_t rs;  // the slot whose (last) read responds in this cycle
  logic  acc_empty;

  assign rs = slot_q[SPM_RD_LAT-1];

  ri_vpp_pool_acc #(
      .CFG(CFG)
  ) u_acc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_start        (i_start),
      .i_bf16         (is_bf16),
      .i_max          (is_max),
      .i_pad_value    (i_layer.pad_value),
      .i_npix         (npix_r),
      .i_claim        (claim),
      .i_claim_bank   (bptr_r),
      .i_claim_ne     (bne),
      .o_bank_busy    (bank_busy_r),
      .i_rs_valid     (rs.valid),
      .i_rs_upd       (rs.upd),
      .i_rs_pad       (rs.pad),
      .i_rs_hold      (rs.hold),
      .i_rs_off       (rs.off),
      .i_rs_pix       (rs.pix),
      .i_rs_bank      (rs.bank),
      .i_rs_last      (rs.last),
      .i_rd_rsp_data  (i_rd_rsp_data),
      .i_rd_rsp_poison(i_rd_rsp_poison),
      .o_ent_valid    (o_ent_valid),
      .i_ent_ready    (i_ent_ready),
      .o_ent_data     (o_ent_data),
      .o_ent_poison   (o_ent_poison),
      .o_empty        (acc_empty)
  );

  always_comb begin
    o_idle     = (state_r == ST_IDLE) && !iv_r && !in_port_r && (rd_q == '0) && acc_empty;
    o_rsp_mine = rd_q[SPM_RD_LAT-1];
  end

  // ---------------------------------------------------------------- assertions
`ifndef SYNTHESIS
  // A read request is held until handed off.
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_addr
  ) && $stable(
      o_rd_tag
  ));
  // At most one read of this reader waits in the port register; only it is accepted.
  a_acc_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_acc |-> in_port_r);
  // A job starts only when the reader is idle, and only a pool job.
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle && i_job.pool);
  // The registered layer decode matches the layer from the start of every job.
  a_start_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (is_bf16 == (i_layer.dtype == DT_BF16))
             && (is_max == (i_layer.mode == POOL_MAX)) && (in_h_r == i_layer.in_h)
             && (in_w_r == i_layer.in_w));
  a_job_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (i_job.nent != 0) && (i_job.npix != 0) && (i_job.npix <= 5'(L)));
  // A slot without a read never enters the delay line beside an accepted read.
  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_acc |-> !(iv_r && !inrd_r && !in_port_r));
  // A group is one block, or interleaved BF16 sum blocks within the accumulator pixels.
  a_grp_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim |-> (bne != 0) && (grp != 0) && (ilv || grp == PW'(1))
           && (!ilv || 32'(grp) * 32'(npix_r) <= L));
  // A slot's accumulator pixel and its pixel of the job are in range.
  a_slot_pix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    slot_go && pix_live |-> (32'(pix_r) < L) && (pp_r < npix_r) && (pj_r < grp_r));
`endif

endmodule
