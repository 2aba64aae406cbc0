// ri_syn_awin: synthesis wrapper of ri_awin_top (activation window) for the unit-by-unit ASAP7
// synthesis and timing runs of syn/run_synth.sh. CONFIG selects the shipped
// configuration (ri_cfg_pkg::CONFIG_VISION or CONFIG_SENSOR); the ports are those of
// ri_awin_top with the same names and widths, so syn/ri_unit.sdc applies unchanged.
// No logic of its own: latency and handshakes are those of ri_awin_top.
module ri_syn_awin
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_awin_pkg::*;
#(
    parameter int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t CFG = cfg_select(CONFIG),
    localparam int unsigned S    = CFG.NUM_SLOTS,
    localparam int unsigned L    = CFG.NUM_LANES,
    localparam int unsigned KW   = kcol_w(CFG),
    localparam int unsigned WB   = CFG.WORD_BITS,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA   = spm_waddr_w(CFG)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic i_test_en,  // clock-gate test enable
    input  csr_t i_csr,  // register fields (error injection)
    output logic o_inj_done,  // single-shot injection applied
    input  layer_t                            i_layer,
    // fill commands
    input  logic                              i_fill_valid,
    output logic                              o_fill_ready,
    input  win_fill_t                         i_fill,
    // scratchpad window port
    output logic                              o_spm_valid,
    input  logic                              i_spm_ready,
    output logic      [  WA-1:0]              o_spm_addr,
    input  logic                              i_spm_rsp_valid,
    input  logic      [  WB-1:0]              i_spm_rsp_data,
    input  logic      [NSUB-1:0]              i_spm_rsp_poison,
    // buffer status to the bitmap scheduler
    output logic      [     1:0]              o_win_full,
    // select stage
    input  logic                              i_sel_valid,
    input  grp_t                              i_sel_grp,
    input  logic      [   S-1:0][KW-1:0]      i_sel_kcol,
    output logic                              o_act_valid,
    output logic      [   S-1:0][ L-1:0][7:0] o_act,
    output logic      [   S-1:0][ L-1:0]      o_act_poison,
    // control
    input  logic                              i_flush,
    output logic                              o_idle,
    output err_evt_t                          o_err
);

  ri_awin_top #(.CFG(CFG)) u_unit (.*);

endmodule
