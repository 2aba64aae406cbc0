// ri_cp_dq: descriptor queue of CFG.DQ_DEPTH entries in a 1R1W RAM, one even-parity bit
// per 32 stored bits (16 descriptor words and the fetch-status flags). The parity is
// computed at the write; an armed INJ_DQ injection then flips inj_mask[63:0] in
// descriptor bits [63:0] (words 0 and 1) and inj_mask[72:64] in the parity bits of
// words 0..8 of that write, so one flipped bit per parity group is detected.
// The head entry is the RAM's read data, which holds until the next read (issued only
// into an empty or popped head), and is checked there: o_parity_err is high while the
// head fails its check. Pop side is first-word fall-through: o_pop_valid with o_pop_data,
// i_pop takes the head. Latency: push to head three cycles (RAM read, head valid one
// cycle after the read data). Capacity counts RAM entries, the read in flight and the head.
module ri_cp_dq
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned DEPTH = CFG.DQ_DEPTH,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // push (from the fetch; room was reserved, so a push is never refused)
    input  logic                  i_push_valid,
    input  dq_entry_t             i_push_data,
    // injection control (register file)
    input  logic                  i_inj_arm,
    input  logic                  i_inj_every,
    input  logic      [      3:0] i_inj_target,
    input  logic      [     72:0] i_inj_mask,    // [63:0] descriptor bits, [72:64] parity bits
    output logic                  o_inj_done,    // a single-shot injection was applied
    // pop
    output logic                  o_pop_valid,
    output dq_entry_t             o_pop_data,
    output logic                  o_parity_err,  // head entry fails its parity check
    input  logic                  i_pop,
    // status
    output logic      [CNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  // ------------------------------------------------------------ state
  logic [     PTR_W-1:0] wr_ptr_r;
  logic [     PTR_W-1:0] wr_ptr_nxt;
  logic [     PTR_W-1:0] rd_ptr_r;
  logic [     PTR_W-1:0] rd_ptr_nxt;
  logic [     CNT_W-1:0] ram_cnt_r;
  logic [     CNT_W-1:0] ram_cnt_nxt;
  logic                  rd_pend_r;  // RAM read issued last cycle
  logic                  head_valid_r;
  logic                  head_valid_nxt;
  logic                  inj_used_r;  // single shot taken; wait for the arm to drop
  logic                  inj_used_nxt;

  logic                  ram_re;
  logic [DQ_STORE_W-1:0] ram_rdata;
  logic [DQ_STORE_W-1:0] wr_word;
  logic [DQ_PGROUPS-1:0] wr_par;
  logic [DQ_PGROUPS-1:0] wr_par_inj;
  logic [DQ_PGROUPS-1:0] rd_par;
  logic [ DQ_DATA_W-1:0] wr_data;
  logic [ DQ_DATA_W-1:0] wr_data_inj;
  logic [ DQ_DATA_W-1:0] head_data;
  logic [DQ_PGROUPS-1:0] head_par;
  logic                  inj_now;

  // ------------------------------------------------------------ write side
  assign wr_data = i_push_data;

  for (genvar g = 0; g < DESC_WORDS; g++) begin : g_wr_par
    ri_parity #(
        .WIDTH(PAR_GRAN)
    ) u_par (
        .i_data  (wr_data[g*PAR_GRAN+:PAR_GRAN]),
        .o_parity(wr_par[g])
    );
  end
  ri_parity #(
      .WIDTH($bits(dq_flags_t))
  ) u_wr_par_flags (
      .i_data  (wr_data[DESC_BITS+:$bits(dq_flags_t)]),
      .o_parity(wr_par[DESC_WORDS])
  );

  // Injection flips stored data bits after the parity was computed.
  always_comb begin
    inj_now = i_push_valid && i_inj_arm && (i_inj_target == INJ_DQ) && (i_inj_every || !inj_used_r);
    wr_data_inj = wr_data;
    wr_par_inj = wr_par;
    if (inj_now) begin
      wr_data_inj[63:0] = wr_data[63:0] ^ i_inj_mask[63:0];
      wr_par_inj[8:0]   = wr_par[8:0] ^ i_inj_mask[72:64];
    end
    wr_word = {wr_par_inj, wr_data_inj};
  end

  always_comb begin
    inj_used_nxt = inj_used_r;
    if (!i_inj_arm) begin
      inj_used_nxt = 1'b0;
    end else if (inj_now && !i_inj_every) begin
      inj_used_nxt = 1'b1;
    end
  end

  assign o_inj_done = inj_now && !i_inj_every;

  // ------------------------------------------------------------ storage
  // Macros at every depth: Sensor-hub's four entries (2,124 bits) would otherwise be a
  // flop array with its write enables and read multiplexer, about a sixth of the unit's
  // cells; the macro tiling is the one Vision-inference's sixteen entries take anyway.
  ri_ram_1r1w #(
      .WIDTH      (DQ_STORE_W),
      .DEPTH      (DEPTH),
      .FORCE_MACRO(1'b1)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata),
      .i_we   (i_push_valid),
      .i_waddr(wr_ptr_r),
      .i_wdata(wr_word)
  );

  // ------------------------------------------------------------ read side
  // One read is in flight at a time and only into an empty (or emptying) head, so the
  // head is refilled three cycles after a pop; the check of one descriptor takes longer.
  // ram_cnt_r excludes a same-cycle write, so a read never targets the word being written.
  always_comb begin
    ram_re = (ram_cnt_r != '0) && !rd_pend_r && (!head_valid_r || i_pop);
  end

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    if (i_push_valid) begin
      wr_ptr_nxt = (wr_ptr_r == PTR_LAST) ? '0 : wr_ptr_r + PTR_W'(1);
    end
    rd_ptr_nxt = rd_ptr_r;
    if (ram_re) begin
      rd_ptr_nxt = (rd_ptr_r == PTR_LAST) ? '0 : rd_ptr_r + PTR_W'(1);
    end
    ram_cnt_nxt = ram_cnt_r + CNT_W'(i_push_valid) - CNT_W'(ram_re);
  end

  always_comb begin
    head_valid_nxt = head_valid_r;
    if (i_pop) begin
      head_valid_nxt = 1'b0;
    end
    if (rd_pend_r) begin
      head_valid_nxt = 1'b1;
    end
  end

  // ------------------------------------------------------------ head check
  // The head is the RAM's read data: it arrives the cycle after the read and holds until
  // the next read, which is issued only when the head is empty or popped, so it is stable
  // from the cycle head_valid_r rises (one cycle after it arrived, the cycle the former
  // head register took it) until the pop. Its parity check starts at the macro output.
  assign head_data = ram_rdata[DQ_DATA_W-1:0];
  assign head_par  = ram_rdata[DQ_DATA_W+:DQ_PGROUPS];

  for (genvar g = 0; g < DESC_WORDS; g++) begin : g_rd_par
    ri_parity #(
        .WIDTH(PAR_GRAN)
    ) u_par (
        .i_data  (head_data[g*PAR_GRAN+:PAR_GRAN]),
        .o_parity(rd_par[g])
    );
  end
  ri_parity #(
      .WIDTH($bits(dq_flags_t))
  ) u_rd_par_flags (
      .i_data  (head_data[DESC_BITS+:$bits(dq_flags_t)]),
      .o_parity(rd_par[DESC_WORDS])
  );

  assign o_pop_valid  = head_valid_r;
  assign o_pop_data   = head_data;
  assign o_parity_err = head_valid_r && (rd_par != head_par);
  assign o_count      = ram_cnt_r + CNT_W'(rd_pend_r) + CNT_W'(head_valid_r);

  // ------------------------------------------------------------ registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      ram_cnt_r    <= '0;
      rd_pend_r    <= 1'b0;
      head_valid_r <= 1'b0;
      inj_used_r   <= 1'b0;
    end else begin
      wr_ptr_r     <= wr_ptr_nxt;
      rd_ptr_r     <= rd_ptr_nxt;
      ram_cnt_r    <= ram_cnt_nxt;
      rd_pend_r    <= ram_re;
      head_valid_r <= head_valid_nxt;
      inj_used_r   <= inj_used_nxt;
    end
  end

  // ------------------------------------------------------------ elaboration checks
  if (DEPTH < 2 || DEPTH > 255) begin : g_bad_depth
    $error("ri_cp_dq: DQ_DEPTH must be 2..255");
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push_valid |-> o_count < CNT_W'(DEPTH));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= CNT_W'(DEPTH));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_pop_valid);
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid && !i_pop |=> o_pop_valid && $stable(
      o_pop_data
  ));
  a_no_fill_full_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pend_r |-> !head_valid_r);
`endif

endmodule
