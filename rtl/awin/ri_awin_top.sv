// ri_awin_top: activation window. Two buffers of WIN_CH channels x NUM_LANES pixels; the
// im2col address generator fills the free buffer for a fill command (stride, dilation,
// padding, depthwise by K ordering) from the scratchpad window port and sets
// o_win_full. The select stage picks, for every slot, the window column i_sel_kcol of
// all lanes and registers it (AWIN_SEL_LAT = 1); a group marked job_last frees its buffer.
module ri_awin_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
  parameter cfg_t CFG = CFG_VISION,
  localparam int unsigned S    = CFG.NUM_SLOTS,
  localparam int unsigned L    = CFG.NUM_LANES,
  localparam int unsigned KW   = kcol_w(CFG),
  localparam int unsigned WB   = CFG.WORD_BITS,
  localparam int unsigned NSUB = WB / SUB_BITS,
  localparam int unsigned WA   = spm_waddr_w(CFG)
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  layer_t                     i_layer,
  // fill commands
  input  logic                       i_fill_valid,
  output logic                       o_fill_ready,
  input  win_fill_t                  i_fill,
  // scratchpad window port
  output logic                       o_spm_valid,
  input  logic                       i_spm_ready,
  output logic [WA-1:0]              o_spm_addr,
  input  logic                       i_spm_rsp_valid,
  input  logic [WB-1:0]              i_spm_rsp_data,
  input  logic [NSUB-1:0]            i_spm_rsp_poison,
  // buffer status to the bitmap scheduler
  output logic [1:0]                 o_win_full,
  // select stage
  input  logic                       i_sel_valid,
  input  grp_t                       i_sel_grp,
  input  logic [S-1:0][KW-1:0]       i_sel_kcol,
  output logic                       o_act_valid,
  output logic [S-1:0][L-1:0][7:0]   o_act,
  output logic [S-1:0][L-1:0]        o_act_poison,
  // control
  input  logic                       i_flush,
  output logic                       o_idle,
  output err_evt_t                   o_err
);
endmodule
