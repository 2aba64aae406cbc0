// ri_syn_bsch: synthesis wrapper of ri_bsch_top (bitmap scheduler) for the unit-by-unit ASAP7
// synthesis and timing runs of syn/run_synth.sh. CONFIG selects the shipped
// configuration (ri_cfg_pkg::CONFIG_VISION or CONFIG_SENSOR); the ports are those of
// ri_bsch_top with the same names and widths, so syn/ri_unit.sdc applies unchanged.
// No logic of its own: latency and handshakes are those of ri_bsch_top.
module ri_syn_bsch
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_bsch_pkg::*;
#(
    parameter int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t CFG = cfg_select(CONFIG),
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned KW = kcol_w(CFG),
    localparam int unsigned TPC = CFG.WSD_TPC
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  csr_t i_csr,  // register fields (error injection)
    output logic o_inj_done,  // single-shot injection applied
    input  layer_t                     i_layer,
    // tile bundle from the weight stream decoder
    input  logic     [TPC-1:0]         i_tile_valid,
    input  tile_t    [TPC-1:0]         i_tile,
    output logic                       o_tile_ready,
    // INT4 scale records from the weight stream decoder
    input  logic                       i_wsc_valid,
    input  wsc_t                       i_wsc,
    output logic                       o_wsc_ready,
    // window buffer status
    input  logic     [    1:0]         i_win_full,
    input  logic                       i_acc_hold,
    // select stage (t0) to the activation window
    output logic                       o_sel_valid,
    output grp_t                       o_sel_grp,
    output logic     [  S-1:0][KW-1:0] o_sel_kcol,
    // weights (t0 + AWIN_SEL_LAT) to the MAC array
    output logic                       o_mac_valid,
    output logic                       o_mac_dtype,
    output logic     [  S-1:0]         o_mac_slot_valid,
    output logic     [  S-1:0][  15:0] o_mac_wt,
    output logic     [  S-1:0]         o_mac_wpoison,
    // row tags and group (t0 + AWIN_SEL_LAT + MAC_LAT) to the accumulator
    output logic                       o_acc_valid,
    output grp_t                       o_acc_grp,
    output logic     [  S-1:0]         o_acc_slot_valid,
    output logic     [  S-1:0][   1:0] o_acc_row,
    // statistics: valid slots issued this cycle
    output logic     [    7:0]         o_nz_slots,
    // control
    input  logic                       i_flush,
    output logic                       o_idle,
    output err_evt_t                   o_err
);

  ri_bsch_top #(.CFG(CFG)) u_unit (.*);

endmodule
