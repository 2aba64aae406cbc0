// ri_ras_top: APB4 subordinate (APB clock), request/acknowledge CDC of one access at a
// time to the core-domain register file, first-error capture, corrected-error counters,
// injection controls, performance counters and the three level interrupts (core clock).
// An access while the core domain is in reset completes with PSLVERR.
module ri_ras_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
  parameter cfg_t CFG = CFG_VISION
) (
  // APB4 subordinate, APB clock domain
  input  logic                  i_pclk,
  input  logic                  i_presetn,
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [11:0]           i_paddr,
  input  logic [31:0]           i_pwdata,
  input  logic [3:0]            i_pstrb,
  input  logic [2:0]            i_pprot,
  output logic [31:0]           o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,
  // core clock domain
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  output csr_t                  o_csr,
  output csr_pulse_t            o_csr_pulse,
  input  cp_sts_t               i_cp_sts,
  input  cp_evt_t               i_cp_evt,
  input  err_evt_t [ERR_IN-1:0] i_err,
  input  logic                  i_ce_spm,
  input  logic                  i_ce_acc,
  input  logic                  i_inj_done_spm,
  input  logic                  i_inj_done_acc,
  input  logic                  i_inj_done_dma,
  // level interrupts, core clock
  output logic                  o_irq_done,
  output logic                  o_irq_ce,
  output logic                  o_irq_fatal
);
endmodule
