// ri_wsd_scq: scale-record queue of the weight stream decoder (INT4 weights, FIFO ID 29).
// A first-word-fall-through FIFO of DEPTH scale records (wsc_t), one push and one pop per
// cycle. Each entry stores an even-parity bit over its data field (the four scales and
// the poison bit) and one over its control field (the entry), flipped at the push by
// i_inj_data / i_inj_ctrl. The head entry is checked where it is offered: o_dperr and
// o_cperr flag a head whose field fails its check (the top poisons or halts).
// o_push_ready is a register (count below DEPTH). i_flush empties the queue and takes
// priority over a push in that cycle.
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

  scq_ent_t ent_in;
  scq_ent_t ent_out;
  logic     fifo_valid;

  assign ent_in.rec  = i_push_rec;
  assign ent_in.dpar = rec_dpar(i_push_rec) ^ i_inj_data;
  assign ent_in.cpar = rec_cpar(i_push_rec) ^ i_inj_ctrl;

  /* verilator lint_off UNUSEDSIGNAL */  // parity is kept per field here, not by the FIFO
  logic fifo_par;
  /* verilator lint_on UNUSEDSIGNAL */

  ri_fifo #(
      .WIDTH($bits(scq_ent_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_push_valid),
      .o_push_ready(o_push_ready),
      .i_push_data (ent_in),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (i_ready),
      .o_pop_data  (ent_out),
      .o_count     (o_count),
      .o_parity_err(fifo_par)
  );

  assign o_valid = fifo_valid;
  assign o_rec   = ent_out.rec;
  assign o_dperr = fifo_valid && (rec_dpar(ent_out.rec) != ent_out.dpar);
  assign o_cperr = fifo_valid && (rec_cpar(ent_out.rec) != ent_out.cpar);

  // ------------------------------------------------------------ parameter checks
  if (DEPTH < 2) begin : g_depth_check
    $error("ri_wsd_scq: DEPTH must be at least 2");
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
