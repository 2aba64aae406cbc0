// ri_bsch_tq: tile input stage and tile queue of the bitmap scheduler. Stage I registers
// the bundle and runs one priority encoder per tile (element indices, present bits, row
// bases); INT4 layers (i_int4) convert each nibble vals[j][3:0] to its INT8 value (i_bf16
// low) or exact BF16 value (i_bf16 high) and keep gend (zero otherwise). Tiles enter a
// TD-deep queue in stream order (FP8 layers use all TD entries, others TDI). The H oldest
// tiles are shown to the packers (o_head, a valid prefix), which pop i_npop per cycle.
// Handshake: o_tile_ready is a register, high when the queue after this cycle's pushes and
// pops has room for stage I's tiles and a full bundle; every valid tile offered while it
// is high is taken. A flush (or reset) empties stage I and the queue in one cycle, a bundle
// taken in that cycle is dropped. Latency: a tile taken in cycle t is shown from t + 2.
// Parity (FIFO ID 14): an even parity bit per entry over its data field (values, poison)
// and one over its control field (the rest), flipped at the write by i_inj_data/_ctrl.
// Every head tile is checked where it is shown: a data-field error shows every value
// poisoned, a control-field error cuts o_head_valid before the tile until the flush. The
// first head tile with an unreported error is offered on o_perr_* (i_perr_take marks it).
// Structure: TPC interleaved banks (stage I rotates its tiles by the write pointer), and
// the head tiles from one logarithmic rotator by the read pointer. FP8 back stream (KB >
// 0): a second rotator shows entries i_bptr .. i_bptr + KB with a parity pass bit each,
// and o_sl_* give the first held seg_last tile from the entries' stored flags.
module ri_bsch_tq
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_bsch_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    parameter int unsigned H = CFG.WSD_TPC + 2,  // tiles shown to the packers
    parameter int unsigned KB = 0,  // FP8 back window: KB + 1 entries, 0 for none
    parameter int unsigned TDI = 1 << $clog2(H + 2 * CFG.WSD_TPC),  // depth used, not FP8
    parameter int unsigned TD = TDI,  // tile queue depth (used whole by FP8 layers)
    localparam int unsigned TPC = CFG.WSD_TPC,
    localparam int unsigned TDW = $clog2(TD)
) (
    input  logic             i_clk,         // clock
    input  logic             i_rst_n,       // synchronous reset, active low
    input  logic             i_flush,       // drop every tile
    input  logic             i_int4,        // layer has INT4 weights
    input  logic             i_bf16,        // layer dtype is BF16
    input  logic             i_fp8,         // layer has FP8 operands: all TD entries
    // tile bundle from the weight stream decoder
    input  logic   [TPC-1:0] i_tile_valid,  // valid tiles, a prefix
    input  tile_t  [TPC-1:0] i_tile,        // tiles
    output logic             o_tile_ready,  // every valid tile is taken
    // oldest tiles to the packers
    output ptile_t [  H-1:0] o_head,        // oldest tiles, stream order
    output logic   [  H-1:0] o_head_valid,  // held tiles, a prefix
    input  logic   [  TDW:0] i_npop,        // tiles the packer takes this cycle
    output logic   [  TDW:0] o_count,       // tiles held in the queue
    // FP8 back window and the first held seg_last tile (zero when KB is 0)
    input  logic   [TDW-1:0] i_bptr,        // first entry of the back window
    output ptile_t [   KB:0] o_bhead,       // entries i_bptr .. i_bptr + KB as stored
    output logic   [   KB:0] o_bhead_ok,    // their parity checks pass
    output logic             o_sl_valid,    // a held tile has seg_last
    output logic   [TDW-1:0] o_sl_ptr,      // the first one's entry
    output logic   [  TDW:0] o_sl_off,      // its distance from the head
    output logic             o_sl_jl,       // it has job_last
    // parity injection: flip the parity of tile k of this cycle's queue write
    input  logic   [TPC-1:0] i_inj_data,    // data-field parity
    input  logic   [TPC-1:0] i_inj_ctrl,    // control-field parity
    output logic             o_wr,          // tiles are written into the queue this cycle
    // parity error of a head tile not yet reported
    output logic             o_perr_valid,  // a head tile fails a parity check
    output logic             o_perr_ctrl,   // its control field fails (else its data)
    output logic   [    7:0] o_perr_entry,  // its accumulator entry field
    input  logic             i_perr_take,   // the report is taken: mark the entry
    // status
    output logic             o_empty        // no tile in stage I or the queue
);

  localparam int unsigned ICW = $clog2(TPC + 1);
  localparam int unsigned HW = $clog2(H);
  localparam int unsigned TPW = (TPC > 1) ? $clog2(TPC) : 1;
  // Banked writes need TPC to divide TD (TD is a power of two): TPC 1, 2 or 4.
  localparam bit BANKED = ((TPC & (TPC - 1)) == 0);

  // Parity of each field of a queue entry (even: the XOR of the field's bits).
  /* verilator lint_off UNUSEDSIGNAL */  // each function reads one field of the entry
  function automatic logic par_data(input ptile_t t);
    return ^{t.vals, t.poison};
  endfunction
  function automatic logic par_ctrl(input ptile_t t);
    return ^{t.elem, t.pres, t.rbase, t.count, t.tcol, t.entry, t.seg_last, t.gend,
             t.job_last, t.pg_last, t.buf_id, t.bank};
  endfunction

  // INT4 weight value (numerics chapter, INT4 weights): the nibble as an INT8 value in
  // bits [7:0] (W4A8), or its exact BF16 value (W4A16).
  function automatic logic [VAL_W-1:0] w4_val(input logic [3:0] n, input logic bf);
    logic [VAL_W-1:0] b;
    case (n)
      4'h0:    b = 16'h0000;  // 0
      4'h1:    b = 16'h3F80;  // 1
      4'h2:    b = 16'h4000;  // 2
      4'h3:    b = 16'h4040;  // 3
      4'h4:    b = 16'h4080;  // 4
      4'h5:    b = 16'h40A0;  // 5
      4'h6:    b = 16'h40C0;  // 6
      4'h7:    b = 16'h40E0;  // 7
      4'h8:    b = 16'hC100;  // -8
      4'h9:    b = 16'hC0E0;  // -7
      4'hA:    b = 16'hC0C0;  // -6
      4'hB:    b = 16'hC0A0;  // -5
      4'hC:    b = 16'hC080;  // -4
      4'hD:    b = 16'hC040;  // -3
      4'hE:    b = 16'hC000;  // -2
      default: b = 16'hBF80;  // -1
    endcase
    return bf ? b : {8'h00, {4{n[3]}}, n};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A tile with its two parity bits as written, and an entry with its reported flag as
  // read.
  typedef struct packed {
    ptile_t t;
    logic   pd;
    logic   pc;
  } wr_ent_t;

  typedef struct packed {
    ptile_t t;
    logic   pd;
    logic   pc;
    logic   rep;
  } rd_ent_t;

  // Entries p .. p + H - 1 (wrapping) of e. Level i (from TDW - 1 down to 0) selects by
  // pointer bit i: afterwards c[j] is entry (p with its bits below i cleared) + j, for the
  // H - 1 + 2^i positions the lower levels still read. Each level updates c in place in
  // ascending j, so c[j + 2^i] is still the previous level's value when read.
  function automatic rd_ent_t [H-1:0] rot_read(input rd_ent_t [TD-1:0] e, input logic [TDW-1:0] p);
    rd_ent_t [H+TD-2:0] c;
    for (int j = 0; j < H + TD - 1; j++) begin
      c[j] = e[j&(TD-1)];
    end
    for (int i = TDW - 1; i >= 0; i--) begin
      for (int j = 0; j < H - 1 + (1 << i); j++) begin
        c[j] = p[i] ? c[j+(1<<i)] : c[j];
      end
    end
    return c[H-1:0];
  endfunction

  // ------------------------------------------------------------ state
  logic    [TPC-1:0] in_vld_r;
  tile_t   [TPC-1:0] in_tile_r;
  ptile_t  [ TD-1:0] tq_r;  // packed: a register file by design, never a RAM
  logic    [ TD-1:0] tq_pd_r;  // data-field parity per entry
  logic    [ TD-1:0] tq_pc_r;  // control-field parity per entry
  logic    [ TD-1:0] tq_rep_r;  // the entry's parity error was reported
  logic    [TDW-1:0] rptr_r;
  logic    [TDW-1:0] wptr_r;
  logic    [  TDW:0] tcnt_r;
  logic              ready_r;

  // ------------------------------------------------------------ combinational signals
  ptile_t  [TPC-1:0] enc;
  logic    [ICW-1:0] in_n;
  logic    [ICW-1:0] in_n_r;
  logic    [  TDW:0] tcnt_nxt;
  logic    [  TDW:0] in_n_nxt;
  logic    [  TDW:0] free_nxt;
  logic    [ TD-1:0] wr_we;  // entry written this cycle
  ptile_t  [ TD-1:0] wr_tile;  // what it takes
  logic    [ TD-1:0] wr_pd;
  logic    [ TD-1:0] wr_pc;
  wr_ent_t [TPC-1:0] wr_in;  // stage I tiles with their parity bits
  rd_ent_t [ TD-1:0] rd_ent;  // every entry as stored
  rd_ent_t [  H-1:0] rd_hd;  // the H oldest entries
  ptile_t  [  H-1:0] hd;  // head tiles as stored
  logic    [  H-1:0] hd_pd;  // their stored parity bits and reported flags
  logic    [  H-1:0] hd_pc;
  logic    [  H-1:0] hd_rep;
  logic    [  H-1:0] hd_valid;
  logic    [  H-1:0] hd_pd_bad;  // data-field parity fails
  logic    [  H-1:0] hd_pc_bad;  // control-field parity fails
  logic    [  H-1:0] hd_new;  // fails and not yet reported
  logic    [ HW-1:0] perr_k;  // first head position with a new failure
  logic    [TDW-1:0] perr_slot;

  // ------------------------------------------------------------ stage I: encoders
  always_comb begin
    in_n   = '0;
    in_n_r = '0;
    for (int k = 0; k < TPC; k++) begin
      in_n   = in_n + ICW'(i_tile_valid[k]);
      in_n_r = in_n_r + ICW'(in_vld_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_vld_r <= '0;
    end else begin
      in_vld_r <= ready_r ? i_tile_valid : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TPC; k++) begin
      if (ready_r && i_tile_valid[k]) begin
        in_tile_r[k] <= i_tile[k];
      end
    end
  end

  for (genvar k = 0; k < TPC; k++) begin : g_enc
    ri_bsch_penc u_penc (
        .i_pattern (in_tile_r[k].pattern),
        .o_elem    (enc[k].elem),
        .o_present (enc[k].pres),
        .o_row_base(enc[k].rbase),
        .o_count   (enc[k].count)
    );
    for (genvar j = 0; j < TILE_ELEMS; j++) begin : g_val
      assign enc[k].vals[j] = i_int4 ? w4_val(
          in_tile_r[k].vals[j][3:0], i_bf16
      ) : in_tile_r[k].vals[j];
    end
    assign enc[k].gend     = i_int4 && in_tile_r[k].gend;
    assign enc[k].tcol     = in_tile_r[k].tcol;
    assign enc[k].entry    = in_tile_r[k].entry;
    assign enc[k].seg_last = in_tile_r[k].seg_last;
    assign enc[k].job_last = in_tile_r[k].job_last;
    assign enc[k].pg_last  = in_tile_r[k].pg_last;
    assign enc[k].buf_id   = in_tile_r[k].buf_id;
    assign enc[k].bank     = in_tile_r[k].bank;
    assign enc[k].poison   = in_tile_r[k].poison;
  end

  // ------------------------------------------------------------ tile queue
  // Per-entry write enables: entry e takes tile k when wptr_r + k == e (at most one k per
  // entry, one compare per tile).
  always_comb begin
    for (int k = 0; k < TPC; k++) begin
      wr_in[k].t  = enc[k];
      wr_in[k].pd = par_data(enc[k]) ^ i_inj_data[k];
      wr_in[k].pc = par_ctrl(enc[k]) ^ i_inj_ctrl[k];
    end
    for (int e = 0; e < TD; e++) begin
      wr_we[e] = 1'b0;
      for (int k = 0; k < TPC; k++) begin
        if (in_vld_r[k] && !i_flush && (wptr_r + TDW'(k) == TDW'(e))) begin
          wr_we[e] = 1'b1;
        end
      end
    end
  end

  if (BANKED) begin : g_wr_bank
    // Entry e lies in bank e mod TPC; the tile that can write it is tile (e - wptr_r) mod
    // TPC, so one TPC-input rotation of the stage I tiles serves every entry of a bank.
    // Indices are unsigned (a size cast of an int is signed, and a negative index is out
    // of range).
    wr_ent_t [TPC-1:0] bank_in;
    always_comb begin
      for (int b = 0; b < TPC; b++) begin
        logic [TPW-1:0] bsel;
        bsel       = (TPW'(unsigned'(b)) - wptr_r[TPW-1:0]) & TPW'(unsigned'(TPC - 1));
        bank_in[b] = wr_in[bsel];
      end
      for (int e = 0; e < TD; e++) begin
        wr_tile[e] = bank_in[e&(TPC-1)].t;
        wr_pd[e]   = bank_in[e&(TPC-1)].pd;
        wr_pc[e]   = bank_in[e&(TPC-1)].pc;
      end
    end
  end else begin : g_wr_sel
    // Other tile counts: an AND-OR select of the tiles per entry.
    always_comb begin
      for (int e = 0; e < TD; e++) begin
        wr_tile[e] = '0;
        wr_pd[e]   = 1'b0;
        wr_pc[e]   = 1'b0;
        for (int k = 0; k < TPC; k++) begin
          if (wptr_r + TDW'(k) == TDW'(e)) begin
            wr_tile[e] = wr_tile[e] | wr_in[k].t;
            wr_pd[e]   = wr_pd[e] | wr_in[k].pd;
            wr_pc[e]   = wr_pc[e] | wr_in[k].pc;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < TD; e++) begin
      if (wr_we[e]) begin
        tq_r[e]    <= wr_tile[e];
        tq_pd_r[e] <= wr_pd[e];
        tq_pc_r[e] <= wr_pc[e];
      end
    end
  end

  assign o_wr = in_vld_r[0] && !i_flush;

  // Reported flags: cleared by the entry's write, set when its report is taken. Control
  // state: reset, so a stale flag never hides the first report of a new entry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tq_rep_r <= '0;
    end else begin
      if (i_perr_take) begin
        tq_rep_r[perr_slot] <= 1'b1;
      end
      for (int e = 0; e < TD; e++) begin
        if (wr_we[e]) begin
          tq_rep_r[e] <= 1'b0;
        end
      end
    end
  end

  assign tcnt_nxt = tcnt_r + (TDW + 1)'(in_n_r) - i_npop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rptr_r <= '0;
      wptr_r <= '0;
      tcnt_r <= '0;
    end else begin
      wptr_r <= wptr_r + TDW'(in_n_r);
      rptr_r <= rptr_r + TDW'(i_npop);
      tcnt_r <= tcnt_nxt;
    end
  end

  // ------------------------------------------------------------ ready register
  // Next cycle's stage I holds the tiles taken now; the queue holds tcnt_nxt.
  assign in_n_nxt = ready_r ? (TDW + 1)'(in_n) : '0;
  // Other layers use TDI entries, so their tile ready is that of a TDI-deep queue.
  assign free_nxt = (i_fp8 ? (TDW + 1)'(TD) : (TDW + 1)'(TDI)) - tcnt_nxt - in_n_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else if (i_flush) begin
      ready_r <= 1'b1;
    end else begin
      ready_r <= (free_nxt >= (TDW + 1)'(TPC));
    end
  end

  assign o_tile_ready = ready_r;

  // ------------------------------------------------------------ head tiles
  // The parity trees sit between the queue's read select and the packers: the data
  // check only feeds the poison bit (registered by the packers' select stage), the
  // control check cuts the valid prefix seen by their decision stage.
  // Read rotator (rot_read): the H oldest entries by the read pointer, as a logarithmic
  // rotation whose 2:1 stages the head positions share.
  always_comb begin
    for (int e = 0; e < TD; e++) begin
      rd_ent[e].t   = tq_r[e];
      rd_ent[e].pd  = tq_pd_r[e];
      rd_ent[e].pc  = tq_pc_r[e];
      rd_ent[e].rep = tq_rep_r[e];
    end
  end

  assign rd_hd = rot_read(rd_ent, rptr_r);

  always_comb begin
    for (int k = 0; k < H; k++) begin
      hd[k]        = rd_hd[k].t;
      hd_pd[k]     = rd_hd[k].pd;
      hd_pc[k]     = rd_hd[k].pc;
      hd_rep[k]    = rd_hd[k].rep;
      hd_valid[k]  = (tcnt_r > (TDW + 1)'(k));
      hd_pd_bad[k] = hd_valid[k] && (par_data(hd[k]) != hd_pd[k]);
      hd_pc_bad[k] = hd_valid[k] && (par_ctrl(hd[k]) != hd_pc[k]);
      hd_new[k]    = (hd_pd_bad[k] || hd_pc_bad[k]) && !hd_rep[k];
    end
  end

  always_comb begin
    logic cut;
    cut = 1'b0;
    for (int k = 0; k < H; k++) begin
      cut              = cut || hd_pc_bad[k];
      o_head[k]        = hd[k];
      o_head[k].poison = hd[k].poison | {TILE_ELEMS{hd_pd_bad[k]}};
      o_head_valid[k]  = hd_valid[k] && !cut;
    end
  end

  // ------------------------------------------------------------ parity reports
  always_comb begin
    perr_k = '0;
    for (int k = H - 1; k >= 0; k--) begin
      if (hd_new[k]) begin
        perr_k = HW'(k);
      end
    end
  end

  assign perr_slot    = rptr_r + TDW'(perr_k);
  assign o_perr_valid = (hd_new != '0);
  assign o_perr_ctrl  = hd_pc_bad[perr_k];
  assign o_perr_entry = hd[perr_k].entry;

  assign o_empty      = (tcnt_r == '0) && (in_vld_r == '0);
  assign o_count      = tcnt_r;

  // ------------------------------------------------------------ FP8 back window
  if (KB > 0) begin : g_back
    rd_ent_t [ H-1:0] bk;  // entries from i_bptr (the first KB + 1 are used)
    logic    [TD-1:0] sl_rot;  // seg_last of the entry k places after the head
    logic    [TD-1:0] jl_rot;

    // The same rotator as the head's, by the back pointer.
    assign bk = rot_read(rd_ent, i_bptr);

    always_comb begin
      for (int k = 0; k <= KB; k++) begin
        o_bhead[k]    = bk[k].t;
        o_bhead_ok[k] = (par_data(bk[k].t) == bk[k].pd) && (par_ctrl(bk[k].t) == bk[k].pc);
      end
    end

    // Stored flags of the held entries in queue order from the head. The first seg_last
    // tile ends the front segment; a wrong flag there is caught by the back window's
    // parity check of that entry (its first entry) before the back stream takes a tile.
    always_comb begin
      for (int k = 0; k < TD; k++) begin
        sl_rot[k] = tq_r[rptr_r+TDW'(unsigned'(k))].seg_last && (tcnt_r > (TDW + 1)'(k));
        jl_rot[k] = tq_r[rptr_r+TDW'(unsigned'(k))].job_last;
      end
    end

    always_comb begin
      o_sl_valid = 1'b0;
      o_sl_off   = '0;
      o_sl_jl    = 1'b0;
      for (int k = TD - 1; k >= 0; k--) begin
        if (sl_rot[k]) begin
          o_sl_valid = 1'b1;
          o_sl_off   = (TDW + 1)'(unsigned'(k));
          o_sl_jl    = jl_rot[k];
        end
      end
    end

    assign o_sl_ptr = rptr_r + TDW'(o_sl_off);
  end else begin : g_no_back
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TDW-1:0] bptr_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign bptr_unused = i_bptr;
    assign o_bhead     = '0;
    assign o_bhead_ok  = '0;
    assign o_sl_valid  = 1'b0;
    assign o_sl_ptr    = '0;
    assign o_sl_off    = '0;
    assign o_sl_jl     = 1'b0;
  end

  // ------------------------------------------------------------ parameter checks
  if (TPC < 1 || TPC > 4) begin : g_tpc_check
    $error("ri_bsch_tq: WSD_TPC must be 1..4");
  end
  if (H < 2 || H > TD) begin : g_h_check
    $error("ri_bsch_tq: H must be 2..TD");
  end
  if (TDI > TD || (TD & (TD - 1)) != 0 || (TDI & (TDI - 1)) != 0) begin : g_td_check
    $error("ri_bsch_tq: TD and TDI must be powers of two, TDI <= TD");
  end
  if (KB + 1 > H) begin : g_kb_check
    $error("ri_bsch_tq: the back window must not be wider than the head");
  end

`ifndef SYNTHESIS
  a_tile_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_tile_valid & (i_tile_valid + 1'b1)) == '0))
  else $error("ri_bsch_tq: tile bundle not prefix-valid");
  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_vld_r[0] |-> (enc[0].count == in_tile_r[0].count))
  else $error("ri_bsch_tq: tile count disagrees with its pattern");
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(tcnt_r) <= TD)
  else $error("ri_bsch_tq: tile queue overflow");
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_npop <= tcnt_r)
  else $error("ri_bsch_tq: pop of tiles not held");
  a_perr_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_perr_take |-> o_perr_valid)
  else $error("ri_bsch_tq: parity report taken without one offered");
  for (genvar k = 0; k < H; k++) begin : g_cut_sva
    a_cut_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hd_pc_bad[k] |-> 32'(i_npop) <= k)
    else $error("ri_bsch_tq: a tile with a control parity error was popped");
  end
  a_room_for_bundle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ready_r |-> (32'(tcnt_r) + 32'(in_n_r) + TPC <= TD))
  else $error("ri_bsch_tq: ready without room for a bundle");
`endif

endmodule
