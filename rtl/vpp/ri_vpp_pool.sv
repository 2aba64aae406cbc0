// ri_vpp_pool: pooling reader of the post-processor. For a pool job (vpp_job_t.pool) it
// reads the input tensor through the post-processor's read port and produces, entry after
// entry, the values of channels ch0 + 4e .. ch0 + 4e + 3 for the pixels of the job
// (numerics chapter, Pooling): INT32 sum or sign-extended maximum for INT8, binary32 fadd
// sum or bf2f of the maximum for BF16. The job's entries are taken in blocks of one
// scratchpad word of channels (WORD_BITS/32 entries INT8, WORD_BITS/64 BF16); per block
// it issues one slot per cycle, pixels inner, window positions (rows, then columns) outer:
// a slot reads the block's channels of one pixel at one position, one word (two when the
// block's bytes straddle a word), and updates the block's accumulators of that pixel in
// one cycle, every channel at once. Padding positions issue no read: average pooling adds
// pad_value, maximum pooling skips them. A BF16 sum over fewer than ACC_GAP pixels is
// padded with idle slots, so an accumulator is updated at most once every ACC_GAP cycles
// (two-cycle FP32 adder). Blocks alternate between two accumulator banks, so one block is
// computed while the previous one is offered entry by entry.
// Reads: o_rd_valid/o_rd_addr/o_rd_tag come from the issue register; i_rd_ready is the
// read port arbiter's hand-off (the read moves into the port register); i_acc/i_acc_tag
// mark the cycle the port accepted a read of this reader, and its response follows
// SPM_RD_LAT cycles later without back-pressure. Slots without a read follow the reads in
// order. Handshakes: i_start pulse with i_job; o_ent_valid/i_ent_ready. i_flush drops the
// job; responses of reads accepted before it are dropped by position.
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
  localparam int unsigned ACC_TAIL = 3;  // accumulate stage to block complete
  localparam int unsigned OFFW = clog2(NBY);  // byte offset in a word
  localparam int unsigned NBE = NBY / 4;  // entries per INT8 block (one word of channels)
  localparam int unsigned NBE_W = clog2(NBE);
  localparam int unsigned NC = NBY;  // accumulator channels per bank (INT8 block)
  localparam int unsigned NCB = NBY / 2;  // BF16 channels per block
  localparam int unsigned CW = 16;  // window and pixel coordinates
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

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
  logic [7:0] eb_r;  // first entry of the block being issued
  logic [OFFW:0] bbytes_r;  // bytes of that block
  logic [CW-1:0] ky_r;
  logic [CW-1:0] kx_r;
  logic [PW-1:0] pix_r;  // slot within the pixel loop
  logic [SPM_AW-1:0] woff_r;  // ky*in_row_pitch + kx*in_pix_pitch
  logic [SPM_AW-1:0] wrow_r;  // ky*in_row_pitch
  logic [SPM_AW-1:0] choff_r;  // byte offset of the block's first channel
  logic bptr_r;  // bank of the next block
  logic [1:0] bank_busy_r;  // bank holds a block being computed or offered
  logic [1:0][3:0] bank_ne_r;  // entries of the bank's block
  logic obank_r;  // bank offered next at the output
  logic [NBE_W-1:0] oe_r;  // entry of that bank offered next

  // per-pixel window origin and base address (ri_vpp_pool_org)
  logic su_done;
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
  logic [3:0] bne;  // entries of the block that claims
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
      .i_run      (state_r == ST_SETUP),
      .i_stride   (stride),
      .i_pad_top  (pad_top),
      .i_pad_left (pad_left),
      .i_out_w    (i_layer.out_w),
      .i_row_pitch(i_layer.in_row_pitch),
      .i_pix_pitch(i_layer.in_pix_pitch),
      .i_in_base  (i_layer.in_base),
      .o_done     (su_done),
      .o_iy0      (iy0_r),
      .o_ix0      (ix0_r),
      .o_base     (base_r)
  );

  // ---------------------------------------------------------------- issue sequence
  always_comb begin
    // BF16 sums wait ACC_GAP cycles between updates of one accumulator
    np_pad = (is_bf16 && !is_max && npix_r < 5'(ACC_GAP)) ? PW'(ACC_GAP) : PW'(npix_r);
    pix_live = (pix_r < PW'(npix_r));
    py = $signed({iy0_r[pix_r[PIW-1:0]][CW], iy0_r[pix_r[PIW-1:0]]}) + $signed({2'b00, ky_r});
    px = $signed({ix0_r[pix_r[PIW-1:0]][CW], ix0_r[pix_r[PIW-1:0]]}) + $signed({2'b00, kx_r});
    in_plane = (py >= 0) && (py < $signed({2'b00, in_h_r})) && (px >= 0) &&
        (px < $signed({2'b00, in_w_r}));
    need_rd = pix_live && in_plane;
    gaddr = base_r[pix_r[PIW-1:0]] + woff_r + choff_r;
    straddle = ({1'b0, gaddr[OFFW-1:0]} + bbytes_r) > (OFFW + 1)'(NBY);
    last_pix = (pix_r == np_pad - PW'(1));
    last_kx = (kx_r == win_w - CW'(1));
    last_ky = (ky_r == win_h - CW'(1));
    last_blk = (9'(eb_r) + (is_bf16 ? 9'(NBE / 2) : 9'(NBE))) >= 9'(nent_r);
    bne      = (9'(nent_r) - 9'(eb_r) > (is_bf16 ? 9'(NBE / 2) : 9'(NBE))) ?
        (is_bf16 ? 4'(NBE / 2) : 4'(NBE)) : 4'(nent_r - eb_r);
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
      bbytes_r <= is_bf16 ? (OFFW + 1)'({bne, 3'b000}) : (OFFW + 1)'({bne, 2'b00});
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
      ST_SETUP: if (su_done) state_nxt = ST_RUN;
      ST_RUN:   if (blk_end && last_blk) state_nxt = ST_DONE;
      ST_DONE:  if (bank_busy_r == 2'b00 && !iv_r) state_nxt = ST_IDLE;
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
        bptr_r  <= 1'b0;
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
            eb_r    <= eb_r + (is_bf16 ? 8'(NBE / 2) : 8'(NBE));
            choff_r <= choff_r + SPM_AW'(NBY);  // a block is one word of channels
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

  // ---------------------------------------------------------------- extract stage
  // The response of a slot's (last) read arrives with slot_q[SPM_RD_LAT-1]; a straddling
  // block's first word was kept one response earlier. The block's bytes are taken at its
  // byte offset from {second word, first word} and registered.
  slot_t             rs;
  logic  [   WB-1:0] hold_data_r;
  logic  [ NSUB-1:0] hold_pois_r;
  logic  [ 2*WB-1:0] win;
  logic  [2*NBY-1:0] win_bpois;
  logic  [   WB-1:0] grp_nxt;
  logic  [  NBY-1:0] grp_bpois_nxt;
  logic  [   WB-1:0] grp_r;
  logic  [  NBY-1:0] grp_bpois_r;
  slot_t             xs_r;
  logic              held_r;  // the first word of a straddling block is kept

  assign rs = slot_q[SPM_RD_LAT-1];

  always_ff @(posedge i_clk) begin
    if (rs.valid && rs.hold) begin
      hold_data_r <= i_rd_rsp_data;
      hold_pois_r <= i_rd_rsp_poison;
    end
  end

  // The second read of a straddling block is this reader's next read after its first:
  // the slot does not advance between them.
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
    grp_nxt       = win[{1'b0, rs.off, 3'b000}+:WB];
    grp_bpois_nxt = win_bpois[{1'b0, rs.off}+:NBY];
    if (rs.pad) begin
      grp_nxt       = is_bf16 ? {NCB{i_layer.pad_value}} : {NBY{i_layer.pad_value[7:0]}};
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
  // acc_r[bank][channel of the block][pixel], packed flip-flops; seen_r marks a maximum
  // that has its first element. INT8 sums and maxima update in one cycle (a pixel may be
  // updated every cycle); BF16 sums go through a two-stage fadd per channel whose result
  // is written back ACC_GAP - 1 cycles after its operands were read.
  logic  [    1:0][ NC-1:0][L-1:0][31:0] acc_r;
  logic  [    1:0][ NC-1:0][L-1:0]       pois_r;
  logic  [    1:0][ NC-1:0][L-1:0]       seen_r;
  logic  [    1:0][NCB-1:0][L-1:0]       nan_r;
  logic  [    1:0]                       clr_bank;
  logic  [ NC-1:0][   31:0]              elem;  // element of each channel, widened
  logic  [ NC-1:0]                       elem_pois;
  /* verilator lint_off UNUSEDSIGNAL */  // only the BF16 channels can be NaN
  logic  [ NC-1:0]                       elem_nan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [ NC-1:0][   31:0]              cur;  // accumulator read for the slot
  logic  [NCB-1:0][   31:0]              fsum;  // fadd result, two cycles later
  slot_t [    1:0]                       fs_q;  // slot of the fadd in flight
  logic                                  fadd_en;
  logic  [PIW-1:0]                       xp;  // pixel of the accumulate stage
  logic  [PIW-1:0]                       fp;  // pixel of the fadd write-back

  assign xp = xs_r.pix[PIW-1:0];
  assign fp = fs_q[1].pix[PIW-1:0];

  always_comb begin
    clr_bank = '0;
    if (claim) clr_bank[bptr_r] = 1'b1;
  end

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      if (is_bf16) begin
        // bf2f: exact; subnormal inputs flushed to zero of their sign
        if (c < NCB) begin
          elem[c] = (grp_r[16*c+7+:8] == 8'h00) ? {grp_r[16*c+15], 31'h0} :
              {grp_r[16*c+:16], 16'h0};
          elem_pois[c] = grp_bpois_r[2*c] || grp_bpois_r[2*c+1];
          elem_nan[c] = (grp_r[16*c+7+:8] == 8'hFF) && (grp_r[16*c+:7] != '0);
        end else begin
          elem[c]      = '0;
          elem_pois[c] = 1'b0;
          elem_nan[c]  = 1'b0;
        end
      end else begin
        elem[c]      = {{24{grp_r[8*c+7]}}, grp_r[8*c+:8]};
        elem_pois[c] = grp_bpois_r[c];
        elem_nan[c]  = 1'b0;
      end
      cur[c] = acc_r[xs_r.bank][c][xp];
    end
  end

  // The binary32 adders advance only while a BF16 sum runs (operand gating).
  assign fadd_en = is_bf16 && !is_max;

  for (genvar c = 0; c < NCB; c++) begin : g_fadd
    ri_fp32_add #(
        .STAGES(2)
    ) u_fadd (
        .i_clk(i_clk),
        .i_en (fadd_en),
        .i_a  (cur[c]),
        .i_b  (elem[c]),
        .o_sum(fsum[c])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fs_q <= '0;
    end else begin
      fs_q <= {fs_q[0], xs_r};
    end
  end

  // BF16 maximum by value: any NaN gives NaN; +0 above -0 (the order of the keys).
  function automatic logic [15:0] key16(input logic [15:0] x);
    return x[15] ? ~x : {1'b1, x[14:0]};
  endfunction

  // One update value and write enable per channel, computed once from the accumulator the
  // slot reads (cur); the flip-flops of the slot's bank and pixel take it through a
  // decoded enable, so no index of the array is computed on the write side.
  logic [NC-1:0][ 31:0] nv;  // one-cycle update value of each channel
  logic [NC-1:0]        nv_we;  // ... and whether it replaces the accumulator
  logic [NC-1:0]        seen_cur;
  logic                 one_upd;  // the slot updates in one cycle (not a BF16 sum)
  logic                 nan_upd;  // the slot may mark a BF16 maximum NaN
  logic                 fs_upd;  // the fadd result of the slot two cycles back is written
  logic [   1:0][L-1:0] sel_x;  // bank and pixel of the accumulate stage
  logic [   1:0][L-1:0] sel_f;  // bank and pixel of the fadd write-back

  assign one_upd = xs_r.upd && !(is_bf16 && !is_max);
  assign nan_upd = xs_r.upd && is_bf16 && is_max;
  assign fs_upd  = fs_q[1].upd && is_bf16 && !is_max;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      seen_cur[c] = seen_r[xs_r.bank][c][xp];
      if (!is_max) begin
        nv[c]    = cur[c] + elem[c];
        nv_we[c] = 1'b1;
      end else if (!is_bf16) begin
        nv[c]    = elem[c];
        nv_we[c] = !seen_cur[c] || ($signed(elem[c]) > $signed(cur[c]));
      end else begin
        nv[c]    = elem[c];
        nv_we[c] = !seen_cur[c] || (key16(elem[c][31:16]) > key16(cur[c][31:16]));
      end
    end
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < L; p++) begin
        sel_x[b][p] = (xs_r.bank == b[0]) && (xp == PIW'(p));
        sel_f[b][p] = (fs_q[1].bank == b[0]) && (fp == PIW'(p));
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_acc_bank
    for (genvar c = 0; c < NC; c++) begin : g_acc_ch
      for (genvar p = 0; p < L; p++) begin : g_acc_pix
        always_ff @(posedge i_clk) begin
          if (clr_bank[b]) begin
            acc_r[b][c][p]  <= '0;
            pois_r[b][c][p] <= 1'b0;
            seen_r[b][c][p] <= 1'b0;
          end
          // INT8 sum and maximum, BF16 maximum: one cycle
          if (one_upd && sel_x[b][p]) begin
            if (nv_we[c]) acc_r[b][c][p] <= nv[c];
            seen_r[b][c][p] <= 1'b1;
          end
          if (xs_r.upd && sel_x[b][p]) begin
            pois_r[b][c][p] <= pois_r[b][c][p] || elem_pois[c];
          end
          // BF16 sum: the fadd result of the slot two cycles back
          if (c < NCB) begin
            if (fs_upd && sel_f[b][p]) acc_r[b][c][p] <= fsum[c];
          end
        end
      end
    end
    for (genvar c = 0; c < NCB; c++) begin : g_nan_ch
      for (genvar p = 0; p < L; p++) begin : g_nan_pix
        always_ff @(posedge i_clk) begin
          if (clr_bank[b]) begin
            nan_r[b][c][p] <= 1'b0;
          end
          if (nan_upd && sel_x[b][p] && elem_nan[c]) begin
            nan_r[b][c][p] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- entry hand-over
  // The block is complete ACC_TAIL cycles after its last slot reached the accumulate
  // stage (the BF16 write-back is two cycles behind it); its entries are then offered in
  // order, entry e' being the block's channels 4e' .. 4e' + 3.
  logic [ACC_TAIL-1:0] tail_q;
  logic [ACC_TAIL-1:0] tail_bank_q;
  logic [         1:0] full_r;
  logic                ent_take;
  logic                ent_last;  // the offered entry is its bank's last

  assign ent_take = o_ent_valid && i_ent_ready;
  assign ent_last = (4'(oe_r) == bank_ne_r[obank_r] - 4'd1);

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
      oe_r        <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (clr_bank[b]) bank_busy_r[b] <= 1'b1;
        if (tail_q[ACC_TAIL-1] && tail_bank_q[ACC_TAIL-1] == b[0]) full_r[b] <= 1'b1;
        if (ent_take && ent_last && obank_r == b[0]) begin
          full_r[b]      <= 1'b0;
          bank_busy_r[b] <= 1'b0;
        end
      end
      if (ent_take) begin
        oe_r <= ent_last ? '0 : oe_r + NBE_W'(1);
        if (ent_last) obank_r <= !obank_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (clr_bank[b]) bank_ne_r[b] <= bne;
    end
  end

  always_comb begin
    o_ent_valid = full_r[obank_r];
    for (int r = 0; r < R; r++) begin
      for (int p = 0; p < L; p++) begin
        o_ent_data[r][p]   = acc_r[obank_r][{oe_r, 2'(r)}][p];
        o_ent_poison[r][p] = pois_r[obank_r][{oe_r, 2'(r)}][p];
        if (is_bf16 && ({oe_r, 2'(r)} < (NBE_W + 2)'(NCB))) begin
          if (nan_r[obank_r][{oe_r, 2'(r)}][p]) o_ent_data[r][p] = QNAN;
        end
      end
    end
  end

  always_comb begin
    o_idle     = (state_r == ST_IDLE) && !iv_r && !in_port_r && (rd_q == '0) && (full_r == '0);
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
    i_start |-> (is_bf16 == (i_layer.dtype == DT_BF16))
             && (is_max == (i_layer.mode == POOL_MAX)) && (in_h_r == i_layer.in_h)
             && (in_w_r == i_layer.in_w));
  a_job_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (i_job.nent != 0) && (i_job.npix != 0) && (i_job.npix <= 5'(L)));
  // A BF16 sum is never updated in two slots less than ACC_GAP cycles apart.
  a_gap1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    is_bf16 && !is_max && xs_r.upd && fs_q[0].upd |-> (xs_r.pix != fs_q[0].pix)
      || (xs_r.bank != fs_q[0].bank));
  a_gap2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    is_bf16 && !is_max && xs_r.upd && fs_q[1].upd |-> (xs_r.pix != fs_q[1].pix)
      || (xs_r.bank != fs_q[1].bank));
  // A slot without a read never enters the delay line beside an accepted read.
  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_acc |-> !(iv_r && !inrd_r && !in_port_r));
  // A block's bytes fit in two words, and its entries in a bank.
  a_blk_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim |-> (bne != 0) && (32'(bne) <= NBE));
  // A bank is cleared only when it holds no block.
  for (genvar b = 0; b < 2; b++) begin : g_chk_bank
    a_clr_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      clr_bank[b] |-> !bank_busy_r[b]);
  end
`endif

endmodule
