// ri_syn_wsd: synthesis wrapper of ri_wsd_top (weight stream decoder) for the unit-by-unit ASAP7
// synthesis and timing runs of syn/run_synth.sh. CONFIG selects the shipped
// configuration (ri_cfg_pkg::CONFIG_VISION or CONFIG_SENSOR); the ports are those of
// ri_wsd_top with the same names and widths, so syn/ri_unit.sdc applies unchanged.
// No logic of its own: latency and handshakes are those of ri_wsd_top.
module ri_syn_wsd
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_wsd_pkg::*;
#(
    parameter int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t CFG = cfg_select(CONFIG),
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA = spm_waddr_w(CFG),
    localparam int unsigned TPC = CFG.WSD_TPC
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  csr_t i_csr,  // register fields (error injection)
    output logic o_inj_done,  // single-shot injection applied
    input  layer_t                        i_layer,
    input  logic                          i_pre_valid,
    input  layer_t                        i_pre_layer,
    // weight jobs
    input  logic                          i_job_valid,
    output logic                          o_job_ready,
    input  wsd_job_t                      i_job,
    // scratchpad metadata port
    output logic                          o_meta_valid,
    input  logic                          i_meta_ready,
    output logic     [  WA-1:0]           o_meta_addr,
    input  logic                          i_meta_rsp_valid,
    input  logic     [  WB-1:0]           i_meta_rsp_data,
    input  logic     [NSUB-1:0]           i_meta_rsp_poison,
    // scratchpad value ports (two words per cycle)
    output logic     [     1:0]           o_val_valid,
    input  logic     [     1:0]           i_val_ready,
    output logic     [     1:0][  WA-1:0] o_val_addr,
    input  logic     [     1:0]           i_val_rsp_valid,
    input  logic     [     1:0][  WB-1:0] i_val_rsp_data,
    input  logic     [     1:0][NSUB-1:0] i_val_rsp_poison,
    // tile bundle to the bitmap scheduler
    output logic     [ TPC-1:0]           o_tile_valid,
    output tile_t    [ TPC-1:0]           o_tile,
    input  logic                          i_tile_ready,
    // INT4 scale records to the bitmap scheduler
    output logic                          o_wsc_valid,
    output wsc_t                          o_wsc,
    input  logic                          i_wsc_ready,
    // control
    input  logic                          i_flush,
    output logic                          o_idle,
    output err_evt_t                      o_err
);

  ri_wsd_top #(.CFG(CFG)) u_unit (.*);

endmodule
