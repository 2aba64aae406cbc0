// ri_model_pkg: transaction-level reference model of Rialto-NPU, written from the
// specification (formats, numerics and compute dataflow chapters). Given the external
// memory image, the register writes and the descriptor ring it computes the expected
// external memory writes, scratchpad contents, completion records and interrupts.
// It never looks at the RTL. The environment (ri_env_pkg) builds on it.
package ri_model_pkg;
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_reg_pkg::*;

  // One stored weight tile as decoded from a BBCSR image.
  typedef struct {
    int          brow;      // block row
    int          col;       // tile column (units of 4 K elements)
    int          pattern;   // 16-bit non-zero pattern
    int          count;     // stored count
    int          val_off;   // byte offset of its first value in the value array
    int          hdr_addr;  // scratchpad byte address of its header
    byte         vals[16];  // stored values in bitmap order (INT8; low byte of BF16)
    bit [15:0]   bvals[16]; // stored BF16 values in bitmap order
    bit          vpois[16]; // value read from a poisoned lane
  } ri_tile_s;

  // One slot of a slot group (doc: compute dataflow, slot grouping).
  typedef struct {
    byte         val;       // weight value
    int          row;       // row tag 0..3
    int          wcol;      // window column 4*(tile column - kc0) + c
    int          tile;      // index of the tile in the segment it came from
    bit          pois;      // the value was read from a poisoned lane
  } ri_slot_s;

  // One BF16 quad (compute dataflow, slot grouping BF16): one non-empty row r of a tile,
  // with its non-zeros in fixed column positions c = 0..3.
  typedef struct {
    int          tile;      // index of the tile in its segment
    int          col;       // tile column (absolute)
    int          row;       // row tag r
    bit [3:0]    present;   // column position c present
    bit [15:0]   w[4];      // weight of position c
    bit          wp[4];     // weight of position c read from a poisoned lane
  } ri_quad_s;

  // Activation table of a command (formats chapter, activation table): 64 entries, each
  // with the poison of the scratchpad lane it was read from.
  typedef struct {
    bit [15:0]   bp[64];
    bit [15:0]   slope[64];
    bit [15:0]   off[64];
    bit          pois[64];
  } ri_pwl_s;

  // Result of a format check on an image.
  typedef struct {
    bit          fail;
    int          check;     // fmt_check_e
    int          brow;
    int          tpos;      // tile position within the block row
    longint      addr;      // scratchpad byte address of the failing item
  } ri_fmt_err_s;

  // Expected completion record plus what the scoreboard needs to judge it.
  typedef struct {
    cpl_rec_t    rec;
    int          cmd;          // index in the model's execution order
    bit          irq_en;
    bit          check_detail; // compare err_info / err_addr
    bit          check_class;  // compare err_class
    bit [31:0]   info_dc;      // with check_detail: err_info bits not predicted
    bit          addr_dc;      // with check_detail: err_addr not predicted
    bit          pc_dc;        // poison_count not predicted (lanes a FIFO error poisoned)
  } ri_exp_cpl_s;

  // One error report as the error log sees it (errors chapter, Error reports and
  // First-error capture), in the order the model predicts them.
  typedef struct {
    int          cls;          // err_class_e
    int          src;          // err_src_e, -1 not predicted
    longint      addr;
    bit [31:0]   info;
    bit [31:0]   info_dc;      // info bits not predicted
    bit          addr_dc;      // address not predicted
    int          tag;          // tag of the command executing at capture, -1 not predicted
    bit          made;         // certainly made
    bit          sure;         // made, and its place in the order is fixed
    int          cmd;          // model command it belongs to, -1 none
  } ri_err_rep_s;

  // Descriptor check codes of the command processor chapter (err_info[7:0] of a rejected
  // descriptor, the descriptor word in err_info[15:8]); the BF16 alignment and the
  // band-streaming codes are in ri_layer.
  localparam int DCHK_OPCODE = 'h01;
  localparam int DCHK_RSVD = 'h02;
  localparam int DCHK_EXT_IO = 'h03;
  localparam int DCHK_DMA_ROW_BYTES = 'h10;
  localparam int DCHK_DMA_ROWS = 'h11;
  localparam int DCHK_DMA_PLANES = 'h12;
  localparam int DCHK_DMA_EXTENT = 'h13;
  localparam int DCHK_MODE = 'h20;
  localparam int DCHK_KH = 'h21;
  localparam int DCHK_KW = 'h22;
  localparam int DCHK_STRIDE = 'h23;
  localparam int DCHK_DIL = 'h24;
  localparam int DCHK_IN_H = 'h25;
  localparam int DCHK_IN_W = 'h26;
  localparam int DCHK_IN_C = 'h27;
  localparam int DCHK_OUT_H = 'h28;
  localparam int DCHK_OUT_W = 'h29;
  localparam int DCHK_OUT_C = 'h2A;
  localparam int DCHK_MATMUL_SHAPE = 'h2B;
  localparam int DCHK_DW_CHANNELS = 'h2C;
  localparam int DCHK_OUT_H_SIZE = 'h2D;
  localparam int DCHK_OUT_W_SIZE = 'h2E;
  localparam int DCHK_IN_PIX_PITCH = 'h2F;
  localparam int DCHK_K_RANGE = 'h34;
  localparam int DCHK_POOL_MODE = 'h40;
  localparam int DCHK_POOL_DIL = 'h41;
  localparam int DCHK_POOL_CHANNELS = 'h42;
  localparam int DCHK_POOL_OUT_FMT = 'h43;
  localparam int DCHK_POOL_RESIDUAL = 'h44;
  localparam int DCHK_POOL_GSHAPE = 'h45;
  localparam int DCHK_POOL_GOUT = 'h46;

  `include "ri_log.svh"
  `include "ri_fp.svh"
  `include "ri_fp8.svh"
  `include "ri_sparse_mem.svh"
  `include "ri_wmat.svh"
  `include "ri_bbcsr.svh"
  `include "ri_slot_groups.svh"
  `include "ri_layer.svh"
  `include "ri_outpath.svh"
  `include "ri_dma_op.svh"
  `include "ri_err_map.svh"
  `include "ri_fifo_par.svh"
  `include "ri_bus_faults.svh"
  `include "ri_errlog_model.svh"
  `include "ri_ref_model.svh"

endpackage
