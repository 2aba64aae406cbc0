// ri_bsch_pkg: types local to the bitmap scheduler (rtl/bsch). The packer's tile record
// holds a tile from the weight stream decoder together with the element indices its
// priority encoder produced: element j of the record is the j-th non-zero in bitmap
// order (element index 4r + c ascending), with value vals[j], its poison poison[j] and
// index elem[j]; for BF16 quad packing it also holds the present bits in element order
// and the value index of the first non-zero of each tile row. INT4 layers hold the
// values already converted (INT8 sign extension or the exact BF16 value), and gend only
// with INT4. No logic.
package ri_bsch_pkg;
  import ri_cfg_pkg::*;

  localparam int unsigned ELEM_W = 4;  // element index within a tile, 4r + c
  localparam int unsigned VAL_W = 16;  // weight value (INT8 in [7:0], BF16 all 16)
  localparam int unsigned VIDX_W = 4;  // value index within a tile

  typedef struct packed {
    logic [TILE_ELEMS-1:0][VAL_W-1:0]  vals;      // non-zeros in bitmap order
    logic [TILE_ELEMS-1:0][ELEM_W-1:0] elem;      // their element indices
    logic [TILE_ELEMS-1:0]             pres;      // element e present (pattern bit 15-e)
    logic [TILE_DIM-1:0][VIDX_W-1:0]   rbase;     // value index of row r's first non-zero
    logic [4:0]                        count;     // non-zeros, 0 for a marker-only tile
    logic [3:0]                        tcol;      // tile column within the K-slice
    logic [7:0]                        entry;     // accumulator entry
    logic                              seg_last;  // last tile of its segment
    logic                              gend;      // INT4, with seg_last: ends a weight group
    logic                              job_last;  // last tile of its job
    logic                              pg_last;   // last tile of its pixel group
    logic                              buf_id;    // window buffer
    logic                              bank;      // accumulator bank
    logic [TILE_ELEMS-1:0]             poison;    // poison[j]: value j is poisoned
  } ptile_t;

  // One weight slot of a group.
  typedef struct packed {
    logic [VAL_W-1:0] wt;      // weight value
    logic             poison;  // weight poisoned
    logic [1:0]       row;     // row tag: output channel 4b + row of block row b
    logic [3:0]       tcol;    // tile column within the K-slice
    logic [1:0]       col;     // column within the tile
  } slot_t;

endpackage
