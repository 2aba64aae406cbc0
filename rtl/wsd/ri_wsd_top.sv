// ri_wsd_top: weight stream decoder. Per weight job, walks the block-row cursors of the
// pass (reset from the pointers at pg_first at no cycle cost), reads headers and column
// indices on the metadata port and values on the two value ports, runs the format checks
// and delivers up to WSD_TPC tiles per cycle in stream order through a tile queue at
// least four tiles deep. Tile bundle: o_tile_valid is a prefix mask; i_tile_ready takes
// every valid tile of the bundle. Scratchpad reads return SPM_RD_LAT cycles after grant.
module ri_wsd_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
  parameter cfg_t CFG = CFG_VISION,
  localparam int unsigned WB   = CFG.WORD_BITS,
  localparam int unsigned NSUB = WB / SUB_BITS,
  localparam int unsigned WA   = spm_waddr_w(CFG),
  localparam int unsigned TPC  = CFG.WSD_TPC
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  layer_t                    i_layer,
  // weight jobs
  input  logic                      i_job_valid,
  output logic                      o_job_ready,
  input  wsd_job_t                  i_job,
  // scratchpad metadata port
  output logic                      o_meta_valid,
  input  logic                      i_meta_ready,
  output logic [WA-1:0]             o_meta_addr,
  input  logic                      i_meta_rsp_valid,
  input  logic [WB-1:0]             i_meta_rsp_data,
  input  logic [NSUB-1:0]           i_meta_rsp_poison,
  // scratchpad value ports (two words per cycle)
  output logic [1:0]                o_val_valid,
  input  logic [1:0]                i_val_ready,
  output logic [1:0][WA-1:0]        o_val_addr,
  input  logic [1:0]                i_val_rsp_valid,
  input  logic [1:0][WB-1:0]        i_val_rsp_data,
  input  logic [1:0][NSUB-1:0]      i_val_rsp_poison,
  // tile bundle to the bitmap scheduler
  output logic [TPC-1:0]            o_tile_valid,
  output tile_t [TPC-1:0]           o_tile,
  input  logic                      i_tile_ready,
  // control
  input  logic                      i_flush,
  output logic                      o_idle,
  output err_evt_t                  o_err
);
endmodule
