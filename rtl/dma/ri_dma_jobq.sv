// ri_dma_jobq: parity-protected job FIFO of the DMA engine with a registered head. A
// flip-flop FIFO (ri_fifo) stores each job with one even-parity bit (inverted by i_flip in
// the push cycle, error injection); the oldest job moves into a head register (a
// ri_reg_slice) as soon as the register is free or being emptied, and its parity is
// checked on that move. A failing job is held in the head register and never offered
// (o_pop_valid stays low) until i_flush; o_par_err pulses once for it, in the cycle of the
// move, unless i_abort is high (the drain empties the path anyway).
// Handshakes: valid/ready on push and pop; o_push_ready is the FIFO's (a register
// compare), o_pop_data comes from the head register. Latency: a job pushed in cycle t is
// offered at t+2; the head reloads in the cycle its job leaves (one job per cycle).
module ri_dma_jobq #(
    parameter int unsigned WIDTH = 32,  // job bits
    parameter int unsigned DEPTH = 4    // FIFO entries (the head register holds one more)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,       // drop every job, a held failing one included
    input  logic             i_abort,       // no report while high
    // push side
    input  logic             i_push_valid,
    output logic             o_push_ready,
    input  logic [WIDTH-1:0] i_push_data,
    input  logic             i_flip,        // store this push with its parity inverted
    // pop side (head register)
    output logic             o_pop_valid,
    input  logic             i_pop_ready,
    output logic [WIDTH-1:0] o_pop_data,
    // status
    output logic             o_par_err,     // a job failed its parity check (pulse)
    output logic             o_busy         // a job is held (FIFO or head register)
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic             fifo_valid;
  logic             fifo_pop;
  logic [  WIDTH:0] fifo_head;  // {parity, job}
  logic [CNT_W-1:0] fifo_count;
  logic             fifo_perr;
  logic             fifo_bad;
  logic             hd_in_ready;
  logic             hd_valid;
  logic             hd_bad;
  logic [WIDTH-1:0] hd_job;
  logic             hd_ready;

  ri_fifo #(
      .WIDTH (WIDTH + 1),
      .DEPTH (DEPTH),
      .PARITY(1'b0)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_push_valid),
      .o_push_ready(o_push_ready),
      .i_push_data ({(^i_push_data) ^ i_flip, i_push_data}),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (fifo_pop),
      .o_pop_data  (fifo_head),
      .o_count     (fifo_count),
      .o_parity_err(fifo_perr)
  );

  // Parity is checked on the move into the head register: each entry is read once.
  assign fifo_bad = ^fifo_head;
  assign fifo_pop = fifo_valid && hd_in_ready && !i_flush;

  // A failing job is never offered and never leaves: only the flush removes it.
  assign hd_ready = i_flush || (i_pop_ready && !hd_bad);

  ri_reg_slice #(
      .WIDTH(WIDTH + 1)
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_valid && !i_flush),
      .o_ready(hd_in_ready),
      .i_data ({fifo_bad, fifo_head[WIDTH-1:0]}),
      .o_valid(hd_valid),
      .i_ready(hd_ready),
      .o_data ({hd_bad, hd_job})
  );

  assign o_pop_valid = hd_valid && !hd_bad;
  assign o_pop_data  = hd_job;
  assign o_par_err   = fifo_pop && fifo_bad && !i_abort;
  assign o_busy      = fifo_valid || hd_valid;

  logic unused_ok;
  assign unused_ok = &{1'b0, fifo_count, fifo_perr};

`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_ready |-> o_pop_valid);
  a_bad_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hd_valid && hd_bad && !i_flush |=> hd_valid && hd_bad && $stable(
      hd_job
  ));
  a_flush_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !hd_valid && !fifo_valid);
`endif

endmodule
