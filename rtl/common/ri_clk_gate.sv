// ri_clk_gate: clock gate wrapper (integrated clock-gating cell).
// The enable is captured by a latch transparent while i_clk is low, so o_gclk only ever
// gets whole high phases of i_clk and never glitches. i_test_en forces the clock on for
// scan. Latency: an enable change takes effect from the next rising edge of i_clk.
// Technology mapping: with RI_ASAP7_CELLS defined (the ASAP7 synthesis settings define it)
// the body is the ASAP7 integrated clock-gating cell ICGx1_ASAP7_75t_R (latch on the low
// phase, ENA or SE opens the gate), so the timer checks i_en and i_test_en against the
// rising edge of i_clk at the cell's enable pins and propagates the clock through the cell
// to the gated registers. Otherwise (simulation, lint, elaboration checks, and synthesis
// tools that define SYNTHESIS without the library) it is the behavioural latch and AND
// gate of the same function.
module ri_clk_gate (
    input  logic i_clk,      // free-running clock
    input  logic i_en,       // functional enable, from the i_clk domain
    input  logic i_test_en,  // scan test: clock always on
    output logic o_gclk      // gated clock
);

`ifdef RI_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_gclk)
  );
`else
  logic en_latch;

  // Transparent while the clock is low: the enable settles before the rising edge.
  always_latch begin
    if (!i_clk) begin
      en_latch = i_en || i_test_en;
    end
  end

  assign o_gclk = i_clk && en_latch;

`ifndef SYNTHESIS
  a_en_known :
  assert property (@(posedge i_clk) !$isunknown({i_en, i_test_en}))
  else $error("ri_clk_gate: enable unknown");
  a_test_on :
  assert property (@(posedge i_clk) i_test_en |-> en_latch)
  else $error("ri_clk_gate: test enable did not open the gate");
`endif
`endif

endmodule
