// ri_wsd_sadr: scale-record addresses of the cursor walk (INT4 weights, gend jobs). The
// record of pass entry e and weight group grp is at scale_base + (br_base + e) *
// scale_pitch + 8 * grp (data formats chapter, Scale table). No multiplier sits in a
// per-cycle path: the pass base scale_base + br_base * scale_pitch is two registers
// (product, then sum) that change only with the base table's br_base (i_pass_br, taken
// when a base-table load starts; the walk restarts many cycles later, so they are settled,
// asserted at every walk cycle); br_lo * scale_pitch and the pass base plus 8 * grp are
// registered from the job register while the job has not walked yet (i_job_first), so
// they hold the job's values when its first entry reaches W2; every later entry's address
// is the previous one plus scale_pitch (entries are walked in order, one per cycle).
// Latency: o_addr is combinational from registers for the entry in W2 (i_w2_first: it is
// the first of its job); i_w2_valid advances the running address.
module ri_wsd_sadr
  import ri_cfg_pkg::*;
  import ri_pkg::*;
(
    input  logic                  i_clk,        // clock
    input  logic                  i_rst_n,      // synchronous reset (assertion only)
    /* verilator lint_off UNUSEDSIGNAL */  // scale fields only
    input  layer_t                i_layer,      // layer of the running command
    input  wsd_job_t              i_job,        // job register of the walker
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [      15:0] i_pass_br,    // br_base of the loaded base table
    input  logic                  i_job_first,  // the job has not walked yet
    input  logic                  i_w1_fire,    // an entry is read (W1)
    input  logic                  i_w2_valid,   // an entry is tested (W2)
    input  logic                  i_w2_first,   // it is the first entry of its job
    output logic     [SPM_AW-1:0] o_addr        // record address of the W2 entry (its group)
);

  logic [SPM_AW-1:0] pprod_r;  // i_pass_br * scale_pitch
  logic [SPM_AW-1:0] pass_r;  // scale_base + i_pass_br * scale_pitch
  logic [SPM_AW-1:0] lo_r;  // br_lo * scale_pitch of the job
  logic [SPM_AW-1:0] jg_r;  // pass base + 8 * grp of the job
  logic [SPM_AW-1:0] row_r;  // address of the entry last in W2

  always_ff @(posedge i_clk) begin
    pprod_r <= SPM_AW'(i_pass_br * i_layer.scale_pitch);
    pass_r  <= i_layer.scale_base + pprod_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_job_first) begin
      lo_r <= SPM_AW'(i_job.br_lo * i_layer.scale_pitch);
      jg_r <= pass_r + SPM_AW'({i_job.grp, 3'b000});
    end
  end

  assign o_addr = i_w2_first ? (jg_r + lo_r) : (row_r + SPM_AW'(i_layer.scale_pitch));

  always_ff @(posedge i_clk) begin
    if (i_w2_valid) begin
      row_r <= o_addr;
    end
  end

`ifndef SYNTHESIS
  a_pass_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_w1_fire |-> (pass_r == i_layer.scale_base + SPM_AW'(i_pass_br * i_layer.scale_pitch)))
  else $error("ri_wsd_sadr: scale pass base not settled at the walk");
`endif

endmodule
