// ri_syn_ras: synthesis wrapper of ri_ras_top (APB registers, CDC, error log, counters,
// interrupts) for the unit-by-unit ASAP7 synthesis and timing runs of syn/run_synth.sh.
// CONFIG selects the shipped configuration (ri_cfg_pkg::CONFIG_VISION or CONFIG_SENSOR);
// the ports are those of ri_ras_top with the same names and widths. Two clocks (core and
// APB, asynchronous): make synth constrains the unit with syn/ri_npu.sdc, make pnr with
// syn/ri_unit_pnr.sdc.
// No logic of its own: latency and handshakes are those of ri_ras_top.
module ri_syn_ras
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t CFG = cfg_select(CONFIG)
) (
    // APB4 subordinate, APB clock domain
    input  logic                    i_pclk,
    input  logic                    i_presetn,
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic       [      11:0] i_paddr,
    input  logic       [      31:0] i_pwdata,
    input  logic       [       3:0] i_pstrb,
    input  logic       [       2:0] i_pprot,
    output logic       [      31:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,
    // core clock domain
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_test_en,
    output csr_t                    o_csr,
    output csr_pulse_t              o_csr_pulse,
    input  cp_sts_t                 i_cp_sts,
    input  cp_evt_t                 i_cp_evt,
    input  err_evt_t   [ERR_IN-1:0] i_err,
    input  logic                    i_ce_spm,
    input  logic                    i_ce_acc,
    input  logic       [ERR_IN-1:0] i_inj_done,
    input  logic       [ERR_IN-1:0] i_err_lost,
    // level interrupts, core clock
    output logic                    o_irq_done,
    output logic                    o_irq_ce,
    output logic                    o_irq_fatal
);

  ri_ras_top #(.CFG(CFG)) u_unit (.*);

endmodule
