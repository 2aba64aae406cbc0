// ri_fv_cp_dq: proof harness of the descriptor queue (ri_cp_dq), unmodified. The
// environment is the ring fetch of the command-processor chapter: a fetch reserves a
// queue entry when DQ_DEPTH - (o_count + reserved) is non-zero (i_reserve), and a push
// uses a reservation; the descriptor check pops only a valid head. Injection controls
// are free. The harness keeps a shadow count of the entries (pushes minus pops) and one
// tracked entry: any push may be chosen (i_track) while none is tracked; the harness
// stores its expected data (the pushed entry with the injection of the chapter applied)
// and whether its check must fail (an odd number of flipped bits in a parity group), and
// counts the entries ahead of it.
// Properties: o_count equals the shadow count; the shadow count never exceeds DQ_DEPTH;
// no push into a full queue; no head while the queue is empty; a held entry reaches the
// head within three cycles of its push (two cycles without a head); the tracked entry
// reaches the head in push order with its expected data, and o_parity_err is high
// exactly when it was corrupted; single-shot injection pulses o_inj_done once per arming.
// Proof properties (FORMAL defined) are single boolean expressions on harness state; the
// same properties follow as concurrent SVA for simulation.
// Latency and handshakes: those of ri_cp_dq (push to head three cycles, pop by i_pop).
module ri_fv_cp_dq
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;
#(
    parameter  int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t        CFG    = cfg_select(CONFIG),
    localparam int unsigned DEPTH  = CFG.DQ_DEPTH,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic                  i_clk,         // clock
    input  logic                  i_rst_n,       // synchronous reset, active low
    // fetch side
    input  logic                  i_reserve,     // the fetch asks for a queue entry
    input  logic                  i_push_valid,  // reserved entry arrives
    input  dq_entry_t             i_push_data,
    input  logic                  i_track,       // follow this push
    // injection control
    input  logic                  i_inj_arm,
    input  logic                  i_inj_every,
    input  logic      [      3:0] i_inj_target,
    input  logic      [     72:0] i_inj_mask,
    // check side
    input  logic                  i_pop,
    // observed outputs
    output logic                  o_pop_valid,
    output dq_entry_t             o_pop_data,
    output logic                  o_parity_err,
    output logic                  o_inj_done,
    output logic      [CNT_W-1:0] o_count
);

  localparam int unsigned HEAD_WAIT_MAX = 2;  // cycles without a head while entries are held

  // ------------------------------------------------------------ design under proof
  ri_cp_dq #(
      .CFG(CFG)
  ) u_dq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .i_push_data (i_push_data),
      .i_inj_arm   (i_inj_arm),
      .i_inj_every (i_inj_every),
      .i_inj_target(i_inj_target),
      .i_inj_mask  (i_inj_mask),
      .o_inj_done  (o_inj_done),
      .o_pop_valid (o_pop_valid),
      .o_pop_data  (o_pop_data),
      .o_parity_err(o_parity_err),
      .i_pop       (i_pop),
      .o_count     (o_count)
  );

  // ------------------------------------------------------------ fetch reservations
  logic [CNT_W:0] rsv_r;  // entries reserved, not yet pushed
  logic [CNT_W:0] rsv_nxt;
  logic           room;
  logic           rsv_take;

  assign room     = ((CNT_W + 1)'(o_count) + rsv_r) < (CNT_W + 1)'(DEPTH);
  assign rsv_take = i_reserve && room;
  assign rsv_nxt  = rsv_r + (CNT_W + 1)'(rsv_take) - (CNT_W + 1)'(i_push_valid);

  // ------------------------------------------------------------ shadow count
  logic [CNT_W:0] occ_r;  // entries pushed and not popped
  logic [CNT_W:0] occ_nxt;
  logic [    1:0] hwait_r;  // consecutive cycles with entries held and no head
  logic [    1:0] hwait_nxt;

  assign occ_nxt = occ_r + (CNT_W + 1)'(i_push_valid) - (CNT_W + 1)'(i_pop);

  always_comb begin
    hwait_nxt = '0;
    if (occ_r != '0 && !o_pop_valid) begin
      hwait_nxt = (hwait_r == '1) ? hwait_r : hwait_r + 2'd1;
    end
  end

  // ------------------------------------------------------------ injection model
  // A write is flipped while armed for the queue, every write with inj_every, otherwise
  // the first write after the arm bit was seen low.
  logic                       shot_r;  // single shot applied, arm not yet seen low
  logic                       shot_nxt;
  logic                       inj_exp;
  logic                       inj_single;
  dq_entry_t                  push_flipped;
  logic      [DQ_PGROUPS-1:0] push_badv;  // parity groups holding an odd number of flips

  assign inj_exp    = i_push_valid && i_inj_arm && (i_inj_target == INJ_DQ) &&
                      (i_inj_every || !shot_r);
  assign inj_single = inj_exp && !i_inj_every;

  always_comb begin
    shot_nxt = shot_r;
    if (!i_inj_arm) begin
      shot_nxt = 1'b0;
    end else if (inj_single) begin
      shot_nxt = 1'b1;
    end
  end

  // Mask bits 0..63 flip descriptor bits 0..63 (words 0 and 1), bits 64..72 the parity
  // bits of words 0..8; a group fails when it holds an odd number of flips.
  always_comb begin
    push_flipped = i_push_data;
    push_badv    = '0;
    if (inj_exp) begin
      push_flipped.desc[63:0] = i_push_data.desc[63:0] ^ i_inj_mask[63:0];
      push_badv[0]            = (^i_inj_mask[31:0]) ^ i_inj_mask[64];
      push_badv[1]            = (^i_inj_mask[63:32]) ^ i_inj_mask[65];
      push_badv[8:2]          = i_inj_mask[72:66];
    end
  end

  // ------------------------------------------------------------ tracked entry
  logic                       trk_valid_r;
  logic                       trk_valid_nxt;
  logic      [       CNT_W:0] trk_ahead_r;  // entries ahead of the tracked one
  logic      [       CNT_W:0] trk_ahead_nxt;
  dq_entry_t                  trk_data_r;
  logic      [DQ_PGROUPS-1:0] trk_badv_r;
  logic                       trk_bad;
  logic                       trk_start;
  logic                       trk_head;  // the tracked entry is at the head

  assign trk_start = i_push_valid && i_track && !trk_valid_r;
  assign trk_head  = trk_valid_r && (trk_ahead_r == '0) && o_pop_valid;
  assign trk_bad   = (trk_badv_r != '0);

  always_comb begin
    trk_valid_nxt = trk_valid_r;
    trk_ahead_nxt = trk_ahead_r;
    if (trk_start) begin
      trk_valid_nxt = 1'b1;
      trk_ahead_nxt = occ_r - (CNT_W + 1)'(i_pop);
    end else if (trk_valid_r && i_pop) begin
      if (trk_ahead_r == '0) begin
        trk_valid_nxt = 1'b0;
      end else begin
        trk_ahead_nxt = trk_ahead_r - 1'b1;
      end
    end
  end

  // ------------------------------------------------------------ registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_r       <= '0;
      occ_r       <= '0;
      hwait_r     <= '0;
      shot_r      <= 1'b0;
      trk_valid_r <= 1'b0;
      trk_ahead_r <= '0;
    end else begin
      rsv_r       <= rsv_nxt;
      occ_r       <= occ_nxt;
      hwait_r     <= hwait_nxt;
      shot_r      <= shot_nxt;
      trk_valid_r <= trk_valid_nxt;
      trk_ahead_r <= trk_ahead_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (trk_start) begin
      trk_data_r <= push_flipped;
      trk_badv_r <= push_badv;
    end
  end

  // ------------------------------------------------------------ proof properties
`ifdef FORMAL
  logic fv_init_r = 1'b1;
  always_ff @(posedge i_clk) begin
    fv_init_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !fv_init_r || !i_rst_n);
  m_push_reserved :
  assume property (@(posedge i_clk) !i_rst_n || !i_push_valid || rsv_r != '0);
  m_pop_valid :
  assume property (@(posedge i_clk) !i_rst_n || !i_pop || o_pop_valid);

  p_count :
  assert property (@(posedge i_clk) !i_rst_n || (CNT_W + 1)'(o_count) == occ_r);
  p_occ_bound :
  assert property (@(posedge i_clk) !i_rst_n || occ_r <= (CNT_W + 1)'(DEPTH));
  p_no_push_full :
  assert property (@(posedge i_clk) !i_rst_n || !i_push_valid || occ_r < (CNT_W + 1)'(DEPTH));
  p_no_head_empty :
  assert property (@(posedge i_clk) !i_rst_n || !o_pop_valid || occ_r != '0);
  p_head_latency :
  assert property (@(posedge i_clk) !i_rst_n || 32'(hwait_r) <= HEAD_WAIT_MAX);
  p_trk_order :
  assert property (@(posedge i_clk) !i_rst_n || !trk_valid_r || trk_ahead_r < occ_r);
  p_trk_data :
  assert property (@(posedge i_clk) !i_rst_n || !trk_head || o_pop_data == trk_data_r);
  p_trk_parity :
  assert property (@(posedge i_clk) !i_rst_n || !trk_head || o_parity_err == trk_bad);
  p_inj_done :
  assert property (@(posedge i_clk) !i_rst_n || o_inj_done == inj_single);

  // Helper invariants, proved with the properties (they make them inductive). They name
  // the queue's internal state: pointers, RAM words and the RAM's read data, which is the
  // head (no head register), whose word is {parity bits, entry}. The tracked entry is at
  // the head or in the read in flight (both the RAM read data), or in the RAM word
  // rd_ptr + entries ahead of it in the RAM.
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit RAM_MACRO = 1'b1;  // branch of ri_ram_1r1w: the queue forces macros

  logic [DQ_STORE_W-1:0] ram_word                                                     [DEPTH];
  logic [DQ_STORE_W-1:0] ram_rd_word;
  logic [DQ_STORE_W-1:0] trk_store;  // word that holds the tracked entry
  logic [DQ_PGROUPS-1:0] trk_par_exp;  // parity bits the tracked word must hold
  logic [     PTR_W-1:0] trk_slot;
  logic [       CNT_W:0] in_ram_ahead;  // entries ahead of the tracked one in the RAM
  logic                  trk_in_ram;
  logic                  trk_in_read;
  logic                  trk_in_head;
  logic                  trk_word_ok;
  logic                  ptr_ok;
  logic [           1:0] h_cnt;  // entries in the head and the read stage

  for (genvar e = 0; e < DEPTH; e++) begin : g_ram_word
    if (RAM_MACRO) begin : g_m
      assign ram_word[e] = u_dq.u_ram.g_macro.mem_r[e];
    end else begin : g_f
      assign ram_word[e] = u_dq.u_ram.g_flops.mem_r[e];
    end
  end
  if (RAM_MACRO) begin : g_rd_m
    assign ram_rd_word = u_dq.u_ram.g_macro.rdata_r;
  end else begin : g_rd_f
    assign ram_rd_word = u_dq.u_ram.g_flops.rdata_r;
  end

  always_comb begin
    for (int unsigned g = 0; g < DESC_WORDS; g++) begin
      trk_par_exp[g] = ^trk_data_r.desc[g*PAR_GRAN+:PAR_GRAN];
    end
    trk_par_exp[DESC_WORDS] = ^trk_data_r.flags;
    trk_par_exp             = trk_par_exp ^ trk_badv_r;
    h_cnt                   = 2'(u_dq.rd_pend_r) + 2'(u_dq.head_valid_r);
    in_ram_ahead            = trk_ahead_r - (CNT_W + 1)'(h_cnt);
    trk_in_head             = trk_valid_r && (trk_ahead_r == '0) && u_dq.head_valid_r;
    trk_in_read             = trk_valid_r && (trk_ahead_r == '0) && u_dq.rd_pend_r;
    trk_in_ram              = trk_valid_r && ((CNT_W + 1)'(h_cnt) <= trk_ahead_r);
    trk_slot                = u_dq.rd_ptr_r + PTR_W'(in_ram_ahead);
    if (trk_in_head || trk_in_read) begin
      trk_store = ram_rd_word;  // the head is the RAM's read data
    end else begin
      trk_store = ram_word[trk_slot];
    end
    trk_word_ok = !trk_valid_r || (trk_store == {trk_par_exp, DQ_DATA_W'(trk_data_r)});
    ptr_ok      = (u_dq.wr_ptr_r == u_dq.rd_ptr_r + PTR_W'(u_dq.ram_cnt_r));
  end

  p_reserved :
  assert property (@(posedge i_clk)
    !i_rst_n || (CNT_W + 2)'(occ_r) + (CNT_W + 2)'(rsv_r) <= (CNT_W + 2)'(DEPTH));
  p_one_stage :
  assert property (@(posedge i_clk) !i_rst_n || !(u_dq.rd_pend_r && u_dq.head_valid_r));
  p_ptrs :
  assert property (@(posedge i_clk) !i_rst_n || ptr_ok);
  p_ram_cnt :
  assert property (@(posedge i_clk) !i_rst_n || u_dq.ram_cnt_r <= CNT_W'(DEPTH));
  p_trk_word :
  assert property (@(posedge i_clk) !i_rst_n || trk_word_ok);
  p_trk_where :
  assert property (@(posedge i_clk)
    !i_rst_n || !trk_valid_r || trk_in_head || trk_in_read || trk_in_ram);
  p_head_refill :
  assert property (@(posedge i_clk)
    !i_rst_n || hwait_r == '0 || u_dq.rd_pend_r || u_dq.head_valid_r);
  p_head_refilled :
  assert property (@(posedge i_clk) !i_rst_n || hwait_r < 2'd2 || u_dq.head_valid_r);
  p_shot :
  assert property (@(posedge i_clk) !i_rst_n || shot_r == u_dq.inj_used_r);

  c_full :
  cover property (@(posedge i_clk) i_rst_n && occ_r == (CNT_W + 1)'(DEPTH) && trk_head);
  c_bad_head :
  cover property (@(posedge i_clk) i_rst_n && trk_head && trk_bad && trk_ahead_r == '0);
`endif

  // ------------------------------------------------------------ simulation SVA
`ifndef SYNTHESIS
  int unsigned sva_fails = 0;  // failed assertions, read by the simulation driver

  function automatic void fail(input string what);
    sva_fails++;
    $display("%0t SVA FAIL ri_fv_cp_dq: %s", $time, what);
  endfunction

  e_push_reserved :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> rsv_r != '0)
  else fail("push without a reserved entry");
  e_pop_valid :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_pop_valid)
  else fail("pop without a head");

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (CNT_W + 1)'(o_count) == occ_r)
  else fail("o_count differs from pushes minus pops");
  a_occ_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r <= (CNT_W + 1)'(DEPTH))
  else fail("more entries than DQ_DEPTH");
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push_valid |-> occ_r < (CNT_W + 1)'(DEPTH))
  else fail("push into a full queue");
  a_no_head_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r == '0 |-> !o_pop_valid)
  else fail("head presented while the queue is empty");
  a_head_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    occ_r != '0 && !o_pop_valid |-> ##[1:2] o_pop_valid)
  else fail("held entry not at the head within three cycles of its push");
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid && !i_pop |=> o_pop_valid && $stable(
      o_pop_data
  ) && $stable(
      o_parity_err
  ))
  else fail("head changed without a pop");
  a_trk_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trk_valid_r |-> trk_ahead_r < occ_r)
  else fail("tracked entry lost");
  a_trk_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trk_head |-> o_pop_data == trk_data_r)
  else fail("tracked entry data differs (order or content)");
  a_trk_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trk_head |-> o_parity_err == trk_bad)
  else fail("parity error does not match the injected corruption");
  a_inj_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inj_done == inj_single)
  else fail("o_inj_done differs from the single-shot model");
`endif

endmodule
