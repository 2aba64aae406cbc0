// ri_vpp_pool_acc: accumulators of the pooling reader (ri_vpp_pool). Each slot of the
// issue sequence reaches it in order with the response of its (last) read, or without a
// read (a padding element or a block marker); it extracts the block's bytes at the slot's
// byte offset (a straddling block's first word is kept one response earlier) and reads
// the accumulators of the slot's bank and pixel in the same cycle (forwarding the writes
// of that cycle), then updates them, every channel at once: INT32 sum or sign-extended
// maximum for INT8, binary32 fadd sum (a two-stage adder per channel, result written
// ACC_GAP - 1 cycles after its operands were registered) or the BF16 maximum. Two
// banks: a group of blocks is computed in one bank while the other is offered entry by
// entry; i_claim clears a bank for the next group. A group of BF16 sums
// may hold up to NUM_LANES blocks interleaved over the accumulator pixels (block j of a
// job with npix pixels in pixels j*npix ..): entry e of the group is block e / (E/2),
// channels 4(e mod E/2) .. + 3, its lane p the accumulator pixel p + j*npix (E: entries
// of an INT8 block, one word of channels).
// Latency: a group is offered ACC_TAIL cycles after its last slot reached the
// accumulate stage. Handshake: o_ent_valid/i_ent_ready.
module ri_vpp_pool_acc
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned L = CFG.NUM_LANES,
    localparam int unsigned R = ACC_ROWS,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NBY = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned OFFW = clog2(NBY),
    localparam int unsigned PW = 5  // accumulator pixel of a slot (0..NUM_LANES-1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,          // abort: drop the job
    input  logic                         i_start,          // a job starts (pulse)
    // layer decode (registered by the reader, held during the job)
    input  logic                         i_bf16,           // BF16 elements
    input  logic                         i_max,            // maximum pooling
    input  logic [    15:0]              i_pad_value,
    input  logic [     4:0]              i_npix,           // pixels of the job
    // group claims
    input  logic                         i_claim,          // clear bank i_claim_bank
    input  logic                         i_claim_bank,
    input  logic [     7:0]              i_claim_ne,       // entries of the group
    output logic [     1:0]              o_bank_busy,      // bank holds a group
    // the slot whose (last) read responds in this cycle
    input  logic                         i_rs_valid,
    input  logic                         i_rs_upd,         // update the accumulators
    input  logic                         i_rs_pad,         // padding element
    input  logic                         i_rs_hold,        // keep the word (straddle)
    input  logic [OFFW-1:0]              i_rs_off,         // byte offset of the block
    input  logic [  PW-1:0]              i_rs_pix,         // accumulator pixel
    input  logic                         i_rs_bank,
    input  logic                         i_rs_last,        // last slot of the group
    input  logic [  WB-1:0]              i_rd_rsp_data,
    input  logic [NSUB-1:0]              i_rd_rsp_poison,
    // values, one entry at a time
    output logic                         o_ent_valid,
    input  logic                         i_ent_ready,
    output logic [   R-1:0][L-1:0][31:0] o_ent_data,
    output logic [   R-1:0][L-1:0]       o_ent_poison,
    output logic                         o_empty           // no group waits to be offered
);

  localparam int unsigned PIW = clog2(L);  // pixel index of the per-pixel arrays
  localparam int unsigned ACC_GAP = 3;  // cycles between updates of one BF16 sum
  localparam int unsigned ACC_TAIL = 3;  // accumulate stage to group complete
  localparam int unsigned NBE = NBY / 4;  // entries per INT8 block (one word of channels)
  localparam int unsigned NBE_W = clog2(NBE);
  localparam int unsigned EPB = NBE / 2;  // entries per BF16 block
  localparam int unsigned NC = NBY;  // accumulator channels per bank (INT8 block)
  localparam int unsigned NCB = NBY / 2;  // BF16 channels per block
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  // A slot as this stage keeps it.
  typedef struct packed {
    logic            valid;
    logic            upd;
    logic            pad;
    logic            hold;
    logic [OFFW-1:0] off;
    logic [PW-1:0]   pix;
    logic            bank;
    logic            last;
  } slot_t;

  slot_t rs;

  always_comb begin
    rs.valid = i_rs_valid;
    rs.upd   = i_rs_upd;
    rs.pad   = i_rs_pad;
    rs.hold  = i_rs_hold;
    rs.off   = i_rs_off;
    rs.pix   = i_rs_pix;
    rs.bank  = i_rs_bank;
    rs.last  = i_rs_last;
  end

  // ---------------------------------------------------------------- extract stage
  // A straddling block's first word was kept one response earlier. The block's bytes are
  // taken at its byte offset from {second word, first word} and registered.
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

  always_ff @(posedge i_clk) begin
    if (rs.valid && rs.hold) begin
      hold_data_r <= i_rd_rsp_data;
      hold_pois_r <= i_rd_rsp_poison;
    end
  end

  // The second read of a straddling block is the reader's next read after its first:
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
      grp_nxt       = i_bf16 ? {NCB{i_pad_value}} : {NBY{i_pad_value[7:0]}};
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
  // that has its first element. The accumulators of a slot's bank and pixel are read in
  // its extract cycle into cur_r, so the accumulate stage starts from registers: INT8
  // sums and maxima and the BF16 maximum update in one cycle from cur_r (a pixel may be
  // updated every cycle); BF16 sums go through a two-stage fadd per channel whose result
  // is written back ACC_GAP - 1 cycles after cur_r fed it.
  // Read-after-write hazard: in its read cycle a slot's accumulator may be written by the
  // slot one cycle ahead (one-cycle update, same pixel: a job of one pixel), by the fadd
  // write-back of the slot three cycles ahead (a BF16 sum at the minimum spacing), or be
  // cleared by a claim. Each of those writes is forwarded into cur_r with the priority
  // the flip-flops give it (clear, then the one-cycle update, then the fadd result), so
  // cur_r always equals the accumulator the flip-flops hold after that cycle. A BF16 sum
  // is never read while its fadd result is one or two cycles from the write-back
  // (asserted, a_gap1 and a_gap2).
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
  logic  [ NC-1:0][   31:0]              rd_val;  // accumulator of the slot being read
  logic  [ NC-1:0]                       rd_seen;
  logic  [ NC-1:0][   31:0]              cur_r;  // accumulator read for the slot
  logic  [ NC-1:0]                       seen_cur_r;
  logic  [NCB-1:0][   31:0]              fsum;  // fadd result, two cycles later
  slot_t [    1:0]                       fs_q;  // slot of the fadd in flight
  logic                                  fadd_en;
  logic  [PIW-1:0]                       rp;  // pixel of the read (extract stage)
  logic  [PIW-1:0]                       xp;  // pixel of the accumulate stage
  logic  [PIW-1:0]                       fp;  // pixel of the fadd write-back
  logic                                  fwd_c;  // the read bank is cleared
  logic                                  fwd_x;  // the one-cycle update writes the read
  logic                                  fwd_f;  // the fadd write-back writes the read

  assign rp = rs.pix[PIW-1:0];
  assign xp = xs_r.pix[PIW-1:0];
  assign fp = fs_q[1].pix[PIW-1:0];

  always_comb begin
    clr_bank = '0;
    if (i_claim) clr_bank[i_claim_bank] = 1'b1;
  end

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      if (i_bf16) begin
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
    end
  end

  // The binary32 adders advance only while a BF16 sum runs (operand gating).
  assign fadd_en = i_bf16 && !i_max;

  for (genvar c = 0; c < NCB; c++) begin : g_fadd
    ri_fp32_add #(
        .STAGES(2)
    ) u_fadd (
        .i_clk(i_clk),
        .i_en (fadd_en),
        .i_a  (cur_r[c]),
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
  // slot read (cur_r); the flip-flops of the slot's bank and pixel take it through a
  // decoded enable, so no index of the array is computed on the write side.
  logic [NC-1:0][ 31:0] nv;  // one-cycle update value of each channel
  logic [NC-1:0]        nv_we;  // ... and whether it replaces the accumulator
  logic                 one_upd;  // the slot updates in one cycle (not a BF16 sum)
  logic                 nan_upd;  // the slot may mark a BF16 maximum NaN
  logic                 fs_upd;  // the fadd result of the slot two cycles back is written
  logic [   1:0][L-1:0] sel_x;  // bank and pixel of the accumulate stage
  logic [   1:0][L-1:0] sel_f;  // bank and pixel of the fadd write-back

  assign one_upd = xs_r.upd && !(i_bf16 && !i_max);
  assign nan_upd = xs_r.upd && i_bf16 && i_max;
  assign fs_upd  = fs_q[1].upd && i_bf16 && !i_max;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      if (!i_max) begin
        nv[c]    = cur_r[c] + elem[c];
        nv_we[c] = 1'b1;
      end else if (!i_bf16) begin
        nv[c]    = elem[c];
        nv_we[c] = !seen_cur_r[c] || ($signed(elem[c]) > $signed(cur_r[c]));
      end else begin
        nv[c]    = elem[c];
        nv_we[c] = !seen_cur_r[c] || (key16(elem[c][31:16]) > key16(cur_r[c][31:16]));
      end
    end
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < L; p++) begin
        sel_x[b][p] = (xs_r.bank == b[0]) && (xp == PIW'(p));
        sel_f[b][p] = (fs_q[1].bank == b[0]) && (fp == PIW'(p));
      end
    end
  end

  // Read of the extract stage's slot, with the writes of the same cycle forwarded.
  assign fwd_c = clr_bank[rs.bank];
  assign fwd_x = one_upd && (xs_r.bank == rs.bank) && (xp == rp);
  assign fwd_f = fs_upd && (fs_q[1].bank == rs.bank) && (fp == rp);

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      rd_val[c]  = acc_r[rs.bank][c][rp];
      rd_seen[c] = seen_r[rs.bank][c][rp];
      if (fwd_c) begin
        rd_val[c]  = '0;
        rd_seen[c] = 1'b0;
      end
      if (fwd_x) begin
        if (nv_we[c]) rd_val[c] = nv[c];
        rd_seen[c] = 1'b1;
      end
      if (c < NCB) begin
        if (fwd_f) rd_val[c] = fsum[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rs.upd) begin
      cur_r      <= rd_val;
      seen_cur_r <= rd_seen;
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
  // The group is complete ACC_TAIL cycles after its last slot reached the accumulate
  // stage (the BF16 write-back is two cycles behind it); its entries are then offered in
  // order. oe_r: entry inside its block (channels 4*oe_r ..); opix_r: the block's first
  // accumulator pixel (j*npix); on_r: entries of the bank already offered.
  logic [ACC_TAIL-1:0]      tail_q;
  logic [ACC_TAIL-1:0]      tail_bank_q;
  logic [         1:0]      full_r;
  logic [         1:0]      bank_busy_r;
  logic [         1:0][7:0] bank_ne_r;  // entries of the bank's group
  logic                     obank_r;  // bank offered next
  logic [   NBE_W-1:0]      oe_r;
  logic [     PIW-1:0]      opix_r;
  logic [         7:0]      on_r;
  logic                     ent_take;
  logic                     ent_last;  // the offered entry is its bank's last
  logic                     blk_last;  // ... is its BF16 block's last

  assign ent_take = o_ent_valid && i_ent_ready;
  assign ent_last = (on_r == bank_ne_r[obank_r] - 8'd1);
  assign blk_last = i_bf16 && (32'(oe_r) == EPB - 1);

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
      opix_r      <= '0;
      on_r        <= '0;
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
        if (ent_last) begin
          oe_r    <= '0;
          opix_r  <= '0;
          on_r    <= '0;
          obank_r <= !obank_r;
        end else if (blk_last) begin
          oe_r   <= '0;
          opix_r <= opix_r + PIW'(i_npix);
          on_r   <= on_r + 8'd1;
        end else begin
          oe_r <= oe_r + NBE_W'(1);
          on_r <= on_r + 8'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (clr_bank[b]) bank_ne_r[b] <= i_claim_ne;
    end
  end

  // Lane p reads accumulator pixel p + opix_r; opix_r is non-zero only in a group of
  // interleaved blocks, whose jobs have fewer than ACC_GAP pixels, so only the lanes below
  // ACC_GAP - 1 take the offset.
  always_comb begin
    o_ent_valid = full_r[obank_r];
    for (int r = 0; r < R; r++) begin
      for (int p = 0; p < L; p++) begin
        logic [PIW-1:0] ap;
        ap                 = (p < ACC_GAP - 1) ? PIW'(p) + opix_r : PIW'(p);
        o_ent_data[r][p]   = acc_r[obank_r][{oe_r, 2'(r)}][ap];
        o_ent_poison[r][p] = pois_r[obank_r][{oe_r, 2'(r)}][ap];
        if (i_bf16 && ({oe_r, 2'(r)} < (NBE_W + 2)'(NCB))) begin
          if (nan_r[obank_r][{oe_r, 2'(r)}][ap]) o_ent_data[r][p] = QNAN;
        end
      end
    end
  end

  assign o_bank_busy = bank_busy_r;
  assign o_empty     = (full_r == '0);

  // ---------------------------------------------------------------- assertions
`ifndef SYNTHESIS
  // An offered entry stays until taken.
  a_ent_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_ent_valid && !i_ent_ready |=> o_ent_valid);
  // A BF16 sum is never updated in two slots less than ACC_GAP cycles apart.
  a_gap1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_bf16 && !i_max && xs_r.upd && fs_q[0].upd |-> (xs_r.pix != fs_q[0].pix)
      || (xs_r.bank != fs_q[0].bank));
  a_gap2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_bf16 && !i_max && xs_r.upd && fs_q[1].upd |-> (xs_r.pix != fs_q[1].pix)
      || (xs_r.bank != fs_q[1].bank));
  // The accumulate stage's operands equal the flip-flops of its bank and pixel: every
  // write of the read cycle was forwarded.
  logic cur_ok;
  always_comb begin
    cur_ok = 1'b1;
    for (int c = 0; c < NC; c++) begin
      if (cur_r[c] != acc_r[xs_r.bank][c][xp]) cur_ok = 1'b0;
      if (seen_cur_r[c] != seen_r[xs_r.bank][c][xp]) cur_ok = 1'b0;
    end
  end
  a_cur_fwd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) xs_r.upd |-> cur_ok);
  // A slot's accumulator pixel is one of the lanes.
  a_pix_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    xs_r.upd |-> (32'(xs_r.pix) < L));
  // A group's entries fit in a bank: one INT8 block, or up to NUM_LANES BF16 blocks.
  a_grp_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_claim |-> (i_claim_ne != 0) && (32'(i_claim_ne) <= (i_bf16 ? L * EPB : NBE)));
  // Only a BF16 sum interleaves blocks.
  a_grp_bf16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_ent_valid && (opix_r != '0) |-> i_bf16 && !i_max && (i_npix < 5'(ACC_GAP)));
  // A bank is cleared only when it holds no group.
  for (genvar b = 0; b < 2; b++) begin : g_chk_bank
    a_clr_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      clr_bank[b] |-> !bank_busy_r[b]);
  end
`endif

endmodule
