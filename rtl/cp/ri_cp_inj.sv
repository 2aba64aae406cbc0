// ri_cp_inj: INJ_FIFO injection hook of the command processor's job FIFOs (IDs BASE..).
// While INJ_CTRL is armed with target INJ_FIFO and inj_mask[3:0] names FIFO BASE + i,
// the next write into that FIFO (every write with inj_every) is stored with its parity
// bit flipped (o_flip[i]). The job FIFOs hold control fields only, so inj_mask[4] (data
// or control field) selects the same parity bit. o_inj_done pulses the cycle after a
// single-shot flip; after it no write is flipped until the arm bit has been seen low,
// so the register file's clearing delay cannot cause a second flip.
// Latency: o_flip combinational from i_wr in the write cycle.
module ri_cp_inj
  import ri_pkg::*;
#(
    parameter int unsigned N    = 3,     // FIFOs of the unit
    parameter logic [3:0]  BASE = 4'd0   // ID of FIFO 0
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the injection fields are used
    input  csr_t         i_csr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [N-1:0] i_wr,       // a write into FIFO i this cycle
    output logic [N-1:0] o_flip,     // flip the write's parity bit
    output logic         o_inj_done  // single-shot injection applied (pulse)
);

  logic         shot_r;  // a single shot was applied since the arm bit was last low
  logic         armed;
  logic [N-1:0] hit;
  logic         done_r;

  assign armed = i_csr.inj_arm && (i_csr.inj_target == INJ_FIFO) && (i_csr.inj_every || !shot_r);

  always_comb begin
    for (int i = 0; i < N; i++) begin
      hit[i] = armed && i_wr[i] && (i_csr.inj_mask[3:0] == BASE + 4'(i));
    end
  end

  assign o_flip = hit;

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

  if (N < 1 || 32'(BASE) + N > 16) begin : g_bad_ids
    $error("ri_cp_inj: FIFO IDs must lie in 0..15");
  end

`ifndef SYNTHESIS
  a_one_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_csr.inj_every && (|hit) |=> !(|hit) || i_csr.inj_every);
  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit));
`endif

endmodule
