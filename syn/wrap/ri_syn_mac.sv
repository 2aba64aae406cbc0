// ri_syn_mac: synthesis wrapper of ri_mac_top (MAC array) for the unit-by-unit ASAP7
// synthesis and timing runs of syn/run_synth.sh. CONFIG selects the shipped
// configuration (ri_cfg_pkg::CONFIG_VISION or CONFIG_SENSOR); the ports are those of
// ri_mac_top with the same names and widths, so syn/ri_unit.sdc applies unchanged.
// No logic of its own: latency and handshakes are those of ri_mac_top.
module ri_syn_mac
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t CFG = cfg_select(CONFIG),
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned L = CFG.NUM_LANES
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic i_test_en,  // clock-gate test enable
    // operands (t0 + AWIN_SEL_LAT)
    input  logic                      i_valid,
    input  logic                      i_dtype,
    input  logic                      i_fp8,
    input  logic                      i_act_e5m2,
    input  logic                      i_wt_e5m2,
    input  logic [S-1:0]              i_slot_valid,
    input  logic [S-1:0][ 15:0]       i_wt,
    input  logic [S-1:0]              i_wpoison,
    input  logic [S-1:0][L-1:0][ 7:0] i_act,
    input  logic [S-1:0][L-1:0]       i_act_poison,
    // products (t0 + AWIN_SEL_LAT + MAC_LAT)
    output logic                      o_valid,
    output logic [S-1:0][L-1:0][31:0] o_prod,
    output logic [S-1:0][L-1:0]       o_prod_poison
);

  ri_mac_top #(.CFG(CFG)) u_unit (.*);

endmodule
