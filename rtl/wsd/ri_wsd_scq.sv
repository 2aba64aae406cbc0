// ri_wsd_scq: scale-record queue of the weight stream decoder (INT4 weights, FIFO ID 29).
// A first-word-fall-through FIFO of DEPTH scale records (wsc_t), one push and one pop per
// cycle. Each entry stores an even-parity bit over its data field (the four scales and
// the poison bit) and one over its control field (the entry), flipped at the push by
// i_inj_data / i_inj_ctrl. The head entry is checked where it is offered: o_dperr and
// o_cperr flag a head whose field fails its check (the top poisons or halts).
// Storage: a ri_ram_1r1w wrapper (one write and one read per cycle, register-file macros
// in both configurations: FORCE_MACRO, as the array is below the wrapper's macro
// threshold) that reads the next head every cycle, and one bypass entry for a record
// pushed into an empty queue. o_push_ready comes from the count register (below DEPTH).
// i_flush empties the queue and takes priority over a push in that cycle.
// Handshakes: push valid/ready, pop valid/ready. Latency: push to o_valid one cycle.
module ri_wsd_scq
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,         // clock
    input  logic             i_rst_n,       // synchronous reset, active low
    input  logic             i_flush,       // drop every record
    // push side
    input  logic             i_push_valid,  // record offered
    output logic             o_push_ready,  // room for one record
    input  wsc_t             i_push_rec,    // record
    // pop side
    output logic             o_valid,       // oldest record available
    output wsc_t             o_rec,         // oldest record
    input  logic             i_ready,       // oldest record taken
    output logic             o_dperr,       // head failed its data-field check
    output logic             o_cperr,       // head failed its control-field check
    // error injection (FIFO ID 29): flip a parity bit of this push
    input  logic             i_inj_data,    // data field
    input  logic             i_inj_ctrl,    // control field
    // status
    output logic [CNT_W-1:0] o_count        // records held
);

  typedef struct packed {
    logic dpar;
    logic cpar;
    wsc_t rec;
  } scq_ent_t;

  /* verilator lint_off UNUSEDSIGNAL */  // each function takes the fields of its parity
  function automatic logic rec_dpar(input wsc_t r);
    return ^{r.scale, r.poison};
  endfunction
  function automatic logic rec_cpar(input wsc_t r);
    return ^r.entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  scq_ent_t             ent_in;
  scq_ent_t             ent_out;
  scq_ent_t             ram_out;
  scq_ent_t             byp_r;  // the head entry while it is not readable from the RAM yet
  logic                 byp_sel_r;  // the head entry is byp_r
  logic     [PTR_W-1:0] wr_ptr_r;
  logic     [PTR_W-1:0] wr_ptr_nxt;
  logic     [PTR_W-1:0] rd_ptr_r;
  logic     [PTR_W-1:0] rd_ptr_nxt;
  logic     [CNT_W-1:0] count_r;
  logic     [CNT_W-1:0] count_nxt;
  logic                 push_fire;
  logic                 pop_fire;

  assign ent_in.rec   = i_push_rec;
  assign ent_in.dpar  = rec_dpar(i_push_rec) ^ i_inj_data;
  assign ent_in.cpar  = rec_cpar(i_push_rec) ^ i_inj_ctrl;

  // ------------------------------------------------------------ pointers and count
  // First-word fall-through with one push and one pop per cycle: ready while fewer than
  // DEPTH records are held, a record pushed is offered the cycle after, flush first.
  assign o_push_ready = (count_r != CNT_W'(DEPTH));
  assign o_valid      = (count_r != '0);
  assign push_fire    = i_push_valid && o_push_ready && !i_flush;
  assign pop_fire     = o_valid && i_ready && !i_flush;
  assign o_count      = count_r;

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (i_flush) begin
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt  = '0;
    end else begin
      if (push_fire) begin
        wr_ptr_nxt = (wr_ptr_r == PTR_LAST) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop_fire) begin
        rd_ptr_nxt = (rd_ptr_r == PTR_LAST) ? '0 : rd_ptr_r + 1'b1;
      end
      count_nxt = count_r + CNT_W'(push_fire) - CNT_W'(pop_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // ------------------------------------------------------------ storage
  // Every record is written into the RAM (one write per cycle) and the RAM reads the next
  // cycle's head entry in every cycle (one read per cycle; its output holds the head).
  // A record pushed into a queue that is empty after this cycle's pop is the next head
  // but only readable from the RAM the cycle after its write (a read in the write cycle
  // returns the old word), so it is also kept in byp_r and offered from there for that
  // one cycle.
  ri_ram_1r1w #(
      .WIDTH      ($bits(scq_ent_t)),
      .DEPTH      (DEPTH),
      .FORCE_MACRO(1'b1)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (i_rst_n),
      .i_raddr(rd_ptr_nxt),
      .o_rdata(ram_out),
      .i_we   (push_fire),
      .i_waddr(wr_ptr_r),
      .i_wdata(ent_in)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      byp_sel_r <= 1'b0;
    end else begin
      byp_sel_r <= push_fire && (wr_ptr_r == rd_ptr_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_fire && (wr_ptr_r == rd_ptr_nxt)) begin
      byp_r <= ent_in;
    end
  end

  assign ent_out = byp_sel_r ? byp_r : ram_out;
  assign o_rec   = ent_out.rec;
  assign o_dperr = o_valid && (rec_dpar(ent_out.rec) != ent_out.dpar);
  assign o_cperr = o_valid && (rec_cpar(ent_out.rec) != ent_out.cpar);

  // ------------------------------------------------------------ parameter checks
  if (DEPTH < 2) begin : g_depth_check
    $error("ri_wsd_scq: DEPTH must be at least 2");
  end
  if (CNT_W < PTR_W) begin : g_cnt_check
    $error("ri_wsd_scq: count narrower than the pointers");
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_push_valid |-> (o_push_ready && 32'(o_count) < DEPTH))
  else $error("ri_wsd_scq: scale-record queue overflow");
  a_pop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_rec.entry))
  else $error("ri_wsd_scq: offered record unknown");
`endif

endmodule
