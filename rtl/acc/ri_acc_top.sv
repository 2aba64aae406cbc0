// ri_acc_top: segmented reduction network and accumulator buffer. Per lane the tagged
// products of a group reduce to four row sums, which read-modify-write the group's entry
// in its bank (two ping-pong banks of SECDED words with poison) with forwarding, so an
// entry updated in consecutive cycles is exact. Accepts one group per cycle, never stalls.
// Drain port: a request in cycle t returns the entry in cycle t + ACC_DRAIN_LAT.
module ri_acc_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
  parameter cfg_t CFG = CFG_VISION,
  localparam int unsigned S  = CFG.NUM_SLOTS,
  localparam int unsigned L  = CFG.NUM_LANES,
  localparam int unsigned EW = acc_entry_w(CFG)
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  csr_t                              i_csr,
  // products from the MAC array
  input  logic                              i_valid,
  input  logic [S-1:0][L-1:0][31:0]         i_prod,
  input  logic [S-1:0][L-1:0]               i_prod_poison,
  // aligned group information from the bitmap scheduler
  input  logic                              i_grp_valid,
  input  grp_t                              i_grp,
  input  logic [S-1:0]                      i_slot_valid,
  input  logic [S-1:0][1:0]                 i_row,
  // bank status and release
  output logic [1:0]                        o_bank_full,
  input  logic                              i_bank_release,
  input  logic                              i_bank_release_id,
  // drain port (post-processor)
  input  logic                              i_drain_valid,
  input  logic                              i_drain_bank,
  input  logic [EW-1:0]                     i_drain_entry,
  output logic                              o_drain_valid,
  output logic [ACC_ROWS-1:0][L-1:0][31:0]  o_drain_data,
  output logic [ACC_ROWS-1:0][L-1:0]        o_drain_poison,
  // control and reliability
  input  logic                              i_flush,
  output logic                              o_idle,
  output err_evt_t                          o_err,
  output logic                              o_ce,
  output logic                              o_inj_done
);
endmodule
