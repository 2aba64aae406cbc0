// ri_ras_perf: performance counters, core clock. CYC (64 bits) counts cycles while
// CTRL.ENABLE is set; BUSY counts cycles with a command executing; CMDS counts
// completion records, one per advance of the consumer index; the four barrier-wait
// counters (PERF_BAR_LOAD/IN/OUT/STORE, 32 bits) count cycles with their cp_sts_t bar_*
// level high. All wrap; all are cleared by the core reset only. A read of the lower
// cycle word (i_snap) latches the upper word, so software reads LO then HI and gets one
// coherent 64-bit value.
// Latency: counters 1 cycle after the counted cycle; snapshot in the cycle of the read.
module ri_ras_perf
  import ri_ras_pkg::*;
(
    input  logic                     i_clk,     // core clock
    input  logic                     i_rst_n,   // core synchronous reset, active low
    input  logic                     i_enable,  // CTRL.ENABLE
    input  logic                     i_busy,    // a command is executing
    input  logic [       15:0]       i_cons,    // consumer index
    input  logic [NUM_BAR-1:0]       i_bar,     // barrier waits, indexed BAR_*
    input  logic                     i_snap,    // PERF_CYC_LO read
    output logic [       63:0]       o_cyc,     // cycles while enabled
    output logic [       31:0]       o_cyc_hi,  // upper word latched at the last LO read
    output logic [       31:0]       o_busy,    // cycles with a command executing
    output logic [       31:0]       o_cmds,    // completion records
    output logic [NUM_BAR-1:0][31:0] o_bar      // cycles with each barrier wait
);

  logic [       63:0]       cyc_r;
  logic [       63:0]       cyc_nxt;
  logic [       31:0]       cyc_hi_r;
  logic [       31:0]       busy_r;
  logic [       31:0]       busy_nxt;
  logic [       31:0]       cmds_r;
  logic [       31:0]       cmds_nxt;
  logic [       15:0]       cons_r;
  logic [NUM_BAR-1:0][31:0] bar_r;
  logic [NUM_BAR-1:0][31:0] bar_nxt;

  always_comb begin
    cyc_nxt = cyc_r;
    if (i_enable) begin
      cyc_nxt = cyc_r + 1'b1;
    end
  end

  always_comb begin
    busy_nxt = busy_r;
    if (i_busy) begin
      busy_nxt = busy_r + 1'b1;
    end
  end

  // The command processor writes one completion record per consumer-index advance.
  always_comb begin
    cmds_nxt = cmds_r;
    if (i_cons != cons_r) begin
      cmds_nxt = cmds_r + 1'b1;
    end
  end

  // Barrier waits: one count per core cycle with the level high.
  always_comb begin
    for (int unsigned b = 0; b < NUM_BAR; b++) begin
      bar_nxt[b] = bar_r[b];
      if (i_bar[b]) begin
        bar_nxt[b] = bar_r[b] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bar_r <= '0;
    end else begin
      bar_r <= bar_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cyc_r    <= '0;
      cyc_hi_r <= '0;
      busy_r   <= '0;
      cmds_r   <= '0;
    end else begin
      cyc_r  <= cyc_nxt;
      busy_r <= busy_nxt;
      cmds_r <= cmds_nxt;
      if (i_snap) begin
        cyc_hi_r <= cyc_r[63:32];
      end
    end
  end

  // Follows the consumer index in reset too, so the first cycle after reset compares
  // against the index the command processor holds and counts nothing.
  always_ff @(posedge i_clk) begin
    cons_r <= i_cons;
  end

  assign o_cyc    = cyc_r;
  assign o_cyc_hi = cyc_hi_r;
  assign o_busy   = busy_r;
  assign o_cmds   = cmds_r;
  assign o_bar    = bar_r;

`ifndef SYNTHESIS
  // One record at a time: the consumer index advances by at most one per cycle.
  a_cons_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cons == cons_r || i_cons == cons_r + 16'd1)
  else $error("ri_ras_perf: consumer index jumped by more than one");
  // The compute stage waits for its input buffer or else for its output buffer, never
  // both in one cycle (dataflow chapter, Band streaming).
  a_bar_compute_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_bar[BAR_IN] && i_bar[BAR_OUT]))
  else $error("ri_ras_perf: compute waits for both buffers in one cycle");
`endif

endmodule
