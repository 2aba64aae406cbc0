// ri_syn_cp: synthesis wrapper of ri_cp_top (command processor) for the unit-by-unit ASAP7
// synthesis and timing runs of syn/run_synth.sh. CONFIG selects the shipped
// configuration (ri_cfg_pkg::CONFIG_VISION or CONFIG_SENSOR); the ports are those of
// ri_cp_top with the same names and widths, so syn/ri_unit.sdc applies unchanged.
// No logic of its own: latency and handshakes are those of ri_cp_top.
module ri_syn_cp
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;
#(
    parameter int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t CFG = cfg_select(CONFIG),
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NBY = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // register file
    input  csr_t                       i_csr,
    input  csr_pulse_t                 i_csr_pulse,
    output cp_sts_t                    o_sts,
    output cp_evt_t                    o_evt,
    // descriptor fetch read client
    output logic                       o_fetch_ar_valid,
    input  logic                       i_fetch_ar_ready,
    output logic       [   AXI_AW-1:0] o_fetch_ar_addr,
    output logic       [ AXI_LENW-1:0] o_fetch_ar_len,
    input  logic                       i_fetch_r_valid,
    output logic                       o_fetch_r_ready,
    input  logic       [       WB-1:0] i_fetch_r_data,
    input  logic       [     NSUB-1:0] i_fetch_r_poison,
    input  logic       [          1:0] i_fetch_r_resp,
    input  logic                       i_fetch_r_last,
    // completion record write client
    output logic                       o_cpl_aw_valid,
    input  logic                       i_cpl_aw_ready,
    output logic       [   AXI_AW-1:0] o_cpl_aw_addr,
    output logic       [ AXI_LENW-1:0] o_cpl_aw_len,
    output logic                       o_cpl_w_valid,
    input  logic                       i_cpl_w_ready,
    output logic       [       WB-1:0] o_cpl_w_data,
    output logic       [      NBY-1:0] o_cpl_w_strb,
    output logic                       o_cpl_w_last,
    input  logic                       i_cpl_b_valid,
    output logic                       o_cpl_b_ready,
    input  logic       [          1:0] i_cpl_b_resp,
    // DMA tasks: load port and store port
    output logic                       o_ld_task_valid,
    input  logic                       i_ld_task_ready,
    output dma_task_t                  o_ld_task,
    input  logic                       i_ld_done,
    input  dma_done_t                  i_ld_result,
    output logic                       o_st_task_valid,
    input  logic                       i_st_task_ready,
    output dma_task_t                  o_st_task,
    input  logic                       i_st_done,
    input  dma_done_t                  i_st_result,
    output logic                       o_dma_abort,
    input  logic                       i_dma_idle,
    // scratchpad writes whose error report may still come, per port (ri_pkg SPM_P_*)
    input  logic       [SPM_PORTS-1:0] i_spm_wr_pend,
    // layer parameters of the front units and of the post-processor
    output layer_t                     o_layer,
    output layer_t                     o_vpp_layer,
    output logic                       o_layer_valid,
    output logic                       o_wsd_pre_valid,
    output layer_t                     o_wsd_pre_layer,
    // window fills
    output logic                       o_fill_valid,
    input  logic                       i_fill_ready,
    output win_fill_t                  o_fill,
    // weight jobs
    output logic                       o_wjob_valid,
    input  logic                       i_wjob_ready,
    output wsd_job_t                   o_wjob,
    // post-processor jobs; i_vpp_done pulses when a job's outputs are all written
    output logic                       o_vjob_valid,
    input  logic                       i_vjob_ready,
    output vpp_job_t                   o_vjob,
    input  logic                       i_vpp_done,
    // compute pipeline flush on abort, and idle status of every compute unit
    output logic                       o_flush,
    input  logic                       i_wsd_idle,
    input  logic                       i_bsch_idle,
    input  logic                       i_awin_idle,
    input  logic                       i_acc_idle,
    input  logic                       i_acc_upd_idle,
    input  logic                       i_vpp_idle,
    // statistics for the completion record
    input  logic       [          7:0] i_nz_slots,
    input  logic       [          7:0] i_vpp_poison,
    // error reports of every unit (ERRI_*), and this unit's own
    input  err_evt_t   [   ERR_IN-1:0] i_err,
    input  logic                       i_acc_err_drain,
    output err_evt_t                   o_err,
    input  logic                       i_hung
);

  ri_cp_top #(.CFG(CFG)) u_unit (.*);

endmodule
