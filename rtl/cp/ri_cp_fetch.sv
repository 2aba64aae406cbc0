// ri_cp_fetch: descriptor ring fetch. While enabled, not halted, the fetch index differs
// from the producer index and the queue has room, issues one read burst per descriptor
// at ring_base + 64 * (index mod 2^ring_log2) (DESC_BYTES / bytes-per-beat beats). Room
// counts queued entries plus fetches in flight, so several fetches may be outstanding
// and every response has a reserved queue entry: r_ready is always high. Beats of one
// descriptor are assembled and the whole entry is pushed with its last beat, flagged
// bus_err (any SLVERR/DECERR beat) or poison (any poisoned beat).
// Latency: AR registered; queue push in the cycle of the last beat. Responses of the
// single fetch ID return in order.
module ri_cp_fetch
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB    = CFG.WORD_BITS,
    localparam int unsigned NSUB  = WB / SUB_BITS,
    localparam int unsigned BEATS = DESC_BITS / WB,
    localparam int unsigned CNT_W = $clog2(CFG.DQ_DEPTH + 1)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // ring registers
    input  logic                     i_enable,       // fetch allowed
    input  logic                     i_halt,         // fatal error: issue nothing new
    /* verilator lint_off UNUSEDSIGNAL */  // bits [5:0] forced to zero (descriptor alignment)
    input  logic      [  AXI_AW-1:0] i_ring_base,    // 64-byte aligned
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [         3:0] i_ring_log2,    // ring entries = 2^ring_log2
    input  logic      [        15:0] i_ring_prod,    // producer index
    // queue occupancy
    input  logic      [   CNT_W-1:0] i_dq_count,     // entries held in the queue
    output logic      [   CNT_W-1:0] o_outstanding,  // fetches issued, entry not yet pushed
    // read client
    output logic                     o_ar_valid,
    input  logic                     i_ar_ready,
    output logic      [  AXI_AW-1:0] o_ar_addr,
    output logic      [AXI_LENW-1:0] o_ar_len,
    input  logic                     i_r_valid,
    output logic                     o_r_ready,
    input  logic      [      WB-1:0] i_r_data,
    input  logic      [    NSUB-1:0] i_r_poison,
    /* verilator lint_off UNUSEDSIGNAL */  // bit 1 alone marks SLVERR and DECERR
    input  logic      [         1:0] i_r_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_r_last,
    // queue push (always accepted: the entry was reserved at issue)
    output logic                     o_push_valid,
    output dq_entry_t                o_push_data
);

  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned ASM_W = DESC_BITS - WB;  // bits held from earlier beats
  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(BEATS - 1);
  localparam int unsigned SLOT_SHIFT = $clog2(DESC_BYTES);

  // ------------------------------------------------------------ state
  logic              ar_valid_r;
  logic              ar_valid_nxt;
  logic [AXI_AW-1:0] ar_addr_r;
  logic [AXI_AW-1:0] ar_addr_nxt;
  logic [      15:0] fetch_idx_r;
  logic [      15:0] fetch_idx_nxt;
  logic [ CNT_W-1:0] outst_r;
  logic [ CNT_W-1:0] outst_nxt;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] beat_nxt;
  logic              bus_err_r;
  logic              bus_err_nxt;
  logic              poison_r;
  logic              poison_nxt;
  logic [ ASM_W-1:0] asm_r;

  logic              issue;  // generate a new AR this cycle
  logic              room;  // a queue entry is free for one more fetch
  logic [      15:0] slot_mask;
  logic [      15:0] slot;
  logic              beat_take;
  logic              beat_last;
  logic              beat_err;
  logic [   CNT_W:0] held;
  logic [AXI_AW-1:0] ring_base_al;  // ring base forced to descriptor alignment

  // ------------------------------------------------------------ issue
  // Room: entries held plus fetches in flight (including the AR being offered) must
  // stay within the queue depth, so every response has a place.
  always_comb begin
    held = (CNT_W + 1)'(i_dq_count) + (CNT_W + 1)'(outst_r);
    room = held < (CNT_W + 1)'(CFG.DQ_DEPTH);
  end

  always_comb begin
    slot_mask = 16'((32'd1 << i_ring_log2) - 32'd1);
    slot = fetch_idx_r & slot_mask;
    ring_base_al = {i_ring_base[AXI_AW-1:SLOT_SHIFT], SLOT_SHIFT'(0)};
    issue     = i_enable && !i_halt && (fetch_idx_r != i_ring_prod) && room &&
                (!ar_valid_r || i_ar_ready);
  end

  always_comb begin
    ar_valid_nxt  = ar_valid_r;
    ar_addr_nxt   = ar_addr_r;
    fetch_idx_nxt = fetch_idx_r;
    if (ar_valid_r && i_ar_ready) begin
      ar_valid_nxt = 1'b0;
    end
    if (issue) begin
      ar_valid_nxt  = 1'b1;
      ar_addr_nxt   = ring_base_al + (AXI_AW'(slot) << SLOT_SHIFT);
      fetch_idx_nxt = fetch_idx_r + 16'd1;
    end
  end

  // ------------------------------------------------------------ responses
  always_comb begin
    beat_take = i_r_valid;
    beat_last = (beat_r == BEAT_LAST);
    beat_err  = i_r_resp[1];  // SLVERR (2) or DECERR (3)
  end

  always_comb begin
    beat_nxt    = beat_r;
    bus_err_nxt = bus_err_r;
    poison_nxt  = poison_r;
    if (beat_take) begin
      if (beat_last) begin
        beat_nxt    = '0;
        bus_err_nxt = 1'b0;
        poison_nxt  = 1'b0;
      end else begin
        beat_nxt    = beat_r + BEAT_W'(1);
        bus_err_nxt = bus_err_r || beat_err;
        poison_nxt  = poison_r || (|i_r_poison);
      end
    end
  end

  always_comb begin
    outst_nxt = outst_r + CNT_W'(issue) - CNT_W'(beat_take && beat_last);
  end

  // Entry: earlier beats from the assembly register, the last beat straight from the bus.
  always_comb begin
    o_push_valid              = beat_take && beat_last;
    o_push_data.desc          = {i_r_data, asm_r};
    o_push_data.flags.bus_err = bus_err_r || beat_err;
    o_push_data.flags.poison  = poison_r || (|i_r_poison);
  end

  // ------------------------------------------------------------ registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r  <= 1'b0;
      fetch_idx_r <= '0;
      outst_r     <= '0;
      beat_r      <= '0;
      bus_err_r   <= 1'b0;
      poison_r    <= 1'b0;
    end else begin
      ar_valid_r  <= ar_valid_nxt;
      fetch_idx_r <= fetch_idx_nxt;
      outst_r     <= outst_nxt;
      beat_r      <= beat_nxt;
      bus_err_r   <= bus_err_nxt;
      poison_r    <= poison_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      ar_addr_r <= ar_addr_nxt;
    end
  end

  // Assembly register: beat b lands in bits [b*WB +: WB]; the last beat is never stored.
  for (genvar b = 0; b < BEATS - 1; b++) begin : g_asm
    always_ff @(posedge i_clk) begin
      if (beat_take && beat_r == BEAT_W'(b)) begin
        asm_r[b*WB+:WB] <= i_r_data;
      end
    end
  end

  assign o_ar_valid    = ar_valid_r;
  assign o_ar_addr     = ar_addr_r;
  assign o_ar_len      = AXI_LENW'(BEATS - 1);
  assign o_r_ready     = 1'b1;
  assign o_outstanding = outst_r;

  // ------------------------------------------------------------ elaboration checks
  if (BEATS < 2 || BEATS * WB != DESC_BITS || BEATS > MAX_BURST) begin : g_bad_beats
    $error("ri_cp_fetch: descriptor must be 2..%0d whole beats", MAX_BURST);
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar_addr
  ));
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held <= (CNT_W + 1)'(CFG.DQ_DEPTH));
  a_no_spurious_r :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> outst_r != '0);
  a_last_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> (i_r_last == beat_last));
  a_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid |-> o_ar_addr[SLOT_SHIFT-1:0] == '0);
`endif

endmodule
