// ri_awin_pkg: types local to the activation window (rtl/awin). Layer constants derived
// once per layer, the fill context produced by the position setup, the channel run
// passed from the run generator to the word splitter, and the per-word write operation
// that travels beside the scratchpad read. Coordinates are signed (COORD_W bits);
// scratchpad byte addresses are computed modulo 2^SPM_AW, which is exact for every
// in-bounds position (out-of-bounds positions never issue a read). No logic.
package ri_awin_pkg;
  import ri_cfg_pkg::*;

  localparam int unsigned COORD_W = 20;  // signed input row / column coordinate
  localparam int unsigned DIM_W = 16;  // layer dimension fields (in_h, out_w, ...)
  localparam int unsigned REM_W = 17;  // signed channel count remaining in a tap
  localparam int unsigned TAP_W = 3;  // kernel tap index (0..6)
  localparam int unsigned NPIX_W = 5;  // win_fill_t npix field
  // Error-injection IDs of the window's FIFOs (INJ_FIFO target, ri_pkg inj_fifo_id).
  localparam ri_pkg::fifo_id_t FIFO_ID_FILL = ri_pkg::FID_AWIN_FILL;  // fill command queue
  localparam ri_pkg::fifo_id_t FIFO_ID_REQ = ri_pkg::FID_AWIN_REQ;  // read request queue

  // Layer constants, registered from i_layer (shift-and-add of small layer fields).
  typedef struct packed {
    logic [SPM_AW-1:0]  padoff;  // pad_top*row_pitch + pad_left*pix_pitch
    logic [SPM_AW-1:0]  spp;     // stride * in_pix_pitch: next output column
    logic [SPM_AW-1:0]  srp;     // stride * in_row_pitch: next output row
    logic [SPM_AW-1:0]  dpp;     // dil * in_pix_pitch: next kernel column
    logic [SPM_AW-1:0]  drp;     // dil * in_row_pitch: next kernel row
    logic [COORD_W-1:0] step;    // stride as a coordinate step
    logic [COORD_W-1:0] dil;     // dilation as a coordinate step
    logic [COORD_W-1:0] neg_pt;  // -pad_top
    logic [COORD_W-1:0] neg_pl;  // -pad_left
    logic               s2;      // stride 2 (shift output coordinates by one)
  } awin_lc_t;

  // Fill context: everything the run generator needs to walk one fill command.
  typedef struct packed {
    logic               poison;   // the fill command failed its data-field parity check
    logic               buf_id;   // window buffer to fill
    logic [NPIX_W-1:0]  npix;     // valid pixels
    logic [DIM_W-1:0]   ox;       // output column of pixel 0 (row wrap at out_w)
    logic [COORD_W-1:0] iy;       // oy0*stride - pad_top: input row of tap row 0
    logic [COORD_W-1:0] ix;       // ox0*stride - pad_left: input column of tap column 0
    logic [SPM_AW-1:0]  rowbase;  // address of (oy0, column 0), tap (0, 0), channel 0
    logic [SPM_AW-1:0]  pixbase;  // address of (oy0, ox0), tap (0, 0), channel 0
    logic [TAP_W-1:0]   ky0;      // first tap of the K-slice
    logic [TAP_W-1:0]   kx0;
    logic [COORD_W-1:0] dy0;      // ky0 * dil
    logic [COORD_W-1:0] dx0;      // kx0 * dil
    logic [SPM_AW-1:0]  tyoff0;   // ky0 * dil * row_pitch
    logic [SPM_AW-1:0]  tapoff0;  // tyoff0 + kx0 * dil * pix_pitch
    logic [SPM_AW-1:0]  tap0;     // tapoff0 + ci0: offset of the slice's first element
    logic [REM_W-1:0]   rem_cp0;  // cp - ci0: K positions left in the first tap
    logic [REM_W-1:0]   rem_c0;   // in_c - ci0: real channels left in the first tap
  } awin_ctx_t;

endpackage
