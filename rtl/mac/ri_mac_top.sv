// ri_mac_top: NUM_SLOTS x NUM_LANES multiply array in MAC_LAT (3) pipeline stages.
// INT8: one signed 8x8 product per cell. Inputs of a cycle appear at the outputs MAC_LAT
// cycles later; there is no handshake and no stall. Empty slots are operand-gated and
// give a zero product. A product is poisoned when its weight or activation is.
module ri_mac_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
  parameter cfg_t CFG = CFG_VISION,
  localparam int unsigned S = CFG.NUM_SLOTS,
  localparam int unsigned L = CFG.NUM_LANES
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  // operands (t0 + AWIN_SEL_LAT)
  input  logic                       i_valid,
  input  logic                       i_dtype,
  input  logic [S-1:0]               i_slot_valid,
  input  logic [S-1:0][15:0]         i_wt,
  input  logic [S-1:0]               i_wpoison,
  input  logic [S-1:0][L-1:0][7:0]   i_act,
  input  logic [S-1:0][L-1:0]        i_act_poison,
  // products (t0 + AWIN_SEL_LAT + MAC_LAT)
  output logic                       o_valid,
  output logic [S-1:0][L-1:0][31:0]  o_prod,
  output logic [S-1:0][L-1:0]        o_prod_poison
);
endmodule
