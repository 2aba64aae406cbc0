// ri_syn_acc: synthesis wrapper of ri_acc_top (accumulator buffer) for the unit-by-unit ASAP7
// synthesis and timing runs of syn/run_synth.sh. CONFIG selects the shipped
// configuration (ri_cfg_pkg::CONFIG_VISION or CONFIG_SENSOR); the ports are those of
// ri_acc_top with the same names and widths, so syn/ri_unit.sdc applies unchanged.
// No logic of its own: latency and handshakes are those of ri_acc_top.
module ri_syn_acc
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t CFG = cfg_select(CONFIG),
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned L = CFG.NUM_LANES,
    localparam int unsigned EW = acc_entry_w(CFG)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_test_en,          // clock-gate test enable
    // only the injection fields are used here
    input  csr_t                                 i_csr,
    // products from the MAC array
    input  logic                                 i_valid,
    input  logic     [       S-1:0][L-1:0][31:0] i_prod,
    input  logic     [       S-1:0][L-1:0]       i_prod_poison,
    // aligned group information from the bitmap scheduler (buf_id and job_last serve the
    // activation window only)
    input  logic                                 i_grp_valid,
    input  grp_t                                 i_grp,
    input  logic     [       S-1:0]              i_slot_valid,
    input  logic     [       S-1:0][  1:0]       i_row,
    // bank status and release
    output logic     [         1:0]              o_bank_full,
    input  logic                                 i_bank_release,
    input  logic                                 i_bank_release_id,
    // drain port (post-processor)
    input  logic                                 i_drain_valid,
    input  logic                                 i_drain_bank,
    input  logic     [      EW-1:0]              i_drain_entry,
    output logic                                 o_drain_valid,
    output logic     [ACC_ROWS-1:0][L-1:0][31:0] o_drain_data,
    output logic     [ACC_ROWS-1:0][L-1:0]       o_drain_poison,
    // control and reliability
    input  logic                                 i_flush,
    output logic                                 o_idle,
    output logic                                 o_upd_idle,
    output err_evt_t                             o_err,
    output logic                                 o_err_drain,
    output logic                                 o_err_hold,
    output logic                                 o_ce,
    output logic                                 o_inj_done
);

  ri_acc_top #(.CFG(CFG)) u_unit (.*);

endmodule
