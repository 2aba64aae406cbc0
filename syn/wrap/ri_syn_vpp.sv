// ri_syn_vpp: synthesis wrapper of ri_vpp_top (post-processor) for the unit-by-unit ASAP7
// synthesis and timing runs of syn/run_synth.sh. CONFIG selects the shipped
// configuration (ri_cfg_pkg::CONFIG_VISION or CONFIG_SENSOR); the ports are those of
// ri_vpp_top with the same names and widths, so syn/ri_unit.sdc applies unchanged.
// No logic of its own: latency and handshakes are those of ri_vpp_top.
module ri_syn_vpp
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t CFG = cfg_select(CONFIG),
    localparam int unsigned L    = CFG.NUM_LANES,
    localparam int unsigned EW   = acc_entry_w(CFG),
    localparam int unsigned WB   = CFG.WORD_BITS,
    localparam int unsigned NBY  = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA   = spm_waddr_w(CFG)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic i_test_en,  // clock-gate test enable
    input  csr_t i_csr,  // register fields (error injection)
    output logic o_inj_done,  // single-shot injection applied
    input  layer_t                               i_layer,
    // jobs
    input  logic                                 i_job_valid,
    output logic                                 o_job_ready,
    input  vpp_job_t                             i_job,
    output logic                                 o_job_done,
    // accumulator banks
    input  logic     [         1:0]              i_bank_full,
    output logic                                 o_bank_release,
    output logic                                 o_bank_release_id,
    output logic                                 o_drain_valid,
    output logic                                 o_drain_bank,
    output logic     [      EW-1:0]              o_drain_entry,
    input  logic                                 i_drain_valid,
    input  logic     [ACC_ROWS-1:0][L-1:0][31:0] i_drain_data,
    input  logic     [ACC_ROWS-1:0][L-1:0]       i_drain_poison,
    // scratchpad read port (parameters, residual)
    output logic                                 o_rd_valid,
    input  logic                                 i_rd_ready,
    output logic     [      WA-1:0]              o_rd_addr,
    input  logic                                 i_rd_rsp_valid,
    input  logic     [      WB-1:0]              i_rd_rsp_data,
    input  logic     [    NSUB-1:0]              i_rd_rsp_poison,
    // scratchpad write port (outputs)
    output logic                                 o_wr_valid,
    input  logic                                 i_wr_ready,
    output logic     [      WA-1:0]              o_wr_addr,
    output logic     [      WB-1:0]              o_wr_data,
    output logic     [     NBY-1:0]              o_wr_strb,
    output logic     [    NSUB-1:0]              o_wr_poison,
    // statistics and control
    output logic     [         7:0]              o_poison_cnt,
    input  logic                                 i_flush,
    output logic                                 o_idle,
    output err_evt_t                             o_err
);

  ri_vpp_top #(.CFG(CFG)) u_unit (.*);

endmodule
