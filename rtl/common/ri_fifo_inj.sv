// ri_fifo_inj: INJ_FIFO injection hook of a unit's parity-protected FIFOs (IDs BASE..).
// While INJ_CTRL is armed with target INJ_FIFO and the ID field of inj_mask (ri_pkg
// inj_fifo_id) names FIFO BASE + i, the next write into that FIFO (every write with
// inj_every) is stored with its parity flipped: o_flip_data[i] (data-field parity; which
// bits the unit chapter says) on the next data-field write (i_wr_data) when the field bit
// (inj_fifo_ctrl) is 0, o_flip_ctrl[i] (control-field parity) on the next control-field
// write (i_wr_ctrl) when it is 1. A FIFO whose fields are written together drives both
// strobes from one write; a FIFO of one field drives both strobes and ORs both flips, so
// either value of the field bit reaches it. Users: command processor, DMA engine, weight
// stream decoder, bitmap scheduler, activation window, post-processor. o_inj_done
// pulses the cycle after a single-shot flip; after it no write is flipped until the arm
// bit has been seen low, so the register file's clearing delay cannot cause a second
// flip.
// Latency: o_flip_* combinational from the write strobes in the write cycle.
module ri_fifo_inj
  import ri_pkg::*;
#(
    parameter int unsigned N    = 3,    // FIFOs of the unit
    parameter fifo_id_t    BASE = '0    // ID of FIFO 0
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the injection fields are used
    input  csr_t         i_csr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [N-1:0] i_wr_data,    // a data-field write into FIFO i this cycle
    input  logic [N-1:0] i_wr_ctrl,    // a control-field write into FIFO i this cycle
    output logic [N-1:0] o_flip_data,  // flip the write's data-field parity
    output logic [N-1:0] o_flip_ctrl,  // flip the write's control-field parity
    output logic         o_inj_done    // single-shot injection applied (pulse)
);

  logic         shot_r;  // a single shot was applied since the arm bit was last low
  logic         armed;
  logic [N-1:0] hit;
  logic         done_r;

  assign armed = i_csr.inj_arm && (i_csr.inj_target == INJ_FIFO) && (i_csr.inj_every || !shot_r);

  always_comb begin
    for (int i = 0; i < N; i++) begin
      hit[i] = armed && (inj_fifo_ctrl(i_csr.inj_mask) ? i_wr_ctrl[i] : i_wr_data[i]) &&
          (inj_fifo_id(i_csr.inj_mask) == BASE + FIFO_ID_W'(i));
    end
  end

  assign o_flip_data = inj_fifo_ctrl(i_csr.inj_mask) ? '0 : hit;
  assign o_flip_ctrl = inj_fifo_ctrl(i_csr.inj_mask) ? hit : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      done_r <= (|hit) && !i_csr.inj_every;
      if (!i_csr.inj_arm) begin
        shot_r <= 1'b0;
      end else if ((|hit) && !i_csr.inj_every) begin
        shot_r <= 1'b1;
      end
    end
  end

  assign o_inj_done = done_r;

  if (N < 1 || 32'(BASE) + N > FIFO_IDS) begin : g_bad_ids
    $error("ri_fifo_inj: FIFO IDs must lie in 0 .. FIFO_IDS - 1");
  end

`ifndef SYNTHESIS
  a_one_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_csr.inj_every && (|hit) |=> !(|hit) || i_csr.inj_every);
  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit));
`endif

endmodule
