// ri_irq_if: the three level interrupts (core clock) and the test-enable input.
interface ri_irq_if (
  input logic clk
);
  logic irq_done;
  logic irq_ce;
  logic irq_fatal;
  logic test_en;
endinterface
