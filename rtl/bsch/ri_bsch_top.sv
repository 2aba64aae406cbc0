// ri_bsch_top: bitmap scheduler. Priority encoders turn each tile header into its ordered
// (row, column) non-zeros; the slot packer fills NUM_SLOTS slots per cycle from successive
// tiles of one segment, closing a group only when full or at the segment end. A group is
// issued (t0) only when its window buffer is full; the select output goes to the window
// at t0, weights to the MAC array at t0 + AWIN_SEL_LAT, row tags and group information to
// the accumulator at t0 + AWIN_SEL_LAT + MAC_LAT through matched delay lines.
module ri_bsch_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
  parameter cfg_t CFG = CFG_VISION,
  localparam int unsigned S   = CFG.NUM_SLOTS,
  localparam int unsigned KW  = kcol_w(CFG),
  localparam int unsigned TPC = CFG.WSD_TPC
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  layer_t                i_layer,
  // tile bundle from the weight stream decoder
  input  logic [TPC-1:0]        i_tile_valid,
  input  tile_t [TPC-1:0]       i_tile,
  output logic                  o_tile_ready,
  // window buffer status
  input  logic [1:0]            i_win_full,
  // select stage (t0) to the activation window
  output logic                  o_sel_valid,
  output grp_t                  o_sel_grp,
  output logic [S-1:0][KW-1:0]  o_sel_kcol,
  // weights (t0 + AWIN_SEL_LAT) to the MAC array
  output logic                  o_mac_valid,
  output logic                  o_mac_dtype,
  output logic [S-1:0]          o_mac_slot_valid,
  output logic [S-1:0][15:0]    o_mac_wt,
  output logic [S-1:0]          o_mac_wpoison,
  // row tags and group (t0 + AWIN_SEL_LAT + MAC_LAT) to the accumulator
  output logic                  o_acc_valid,
  output grp_t                  o_acc_grp,
  output logic [S-1:0]          o_acc_slot_valid,
  output logic [S-1:0][1:0]     o_acc_row,
  // statistics: valid slots issued this cycle
  output logic [7:0]            o_nz_slots,
  // control
  input  logic                  i_flush,
  output logic                  o_idle,
  output err_evt_t              o_err
);
endmodule
