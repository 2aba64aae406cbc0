// ri_wsd_pkg: types local to the weight stream decoder (rtl/wsd). The cursor-table fields
// (base and working cursor), the segment descriptor passed from the cursor walker to the
// metadata fetcher and the tile decoder, the cursor write-back, the tile descriptors of a
// bundle passed from the tile decoder to the value stage, the read tags of the base-table
// load and of the column-index reads, and the format-check report. A segment of a
// group-end job (wsd_job_t.gend) also carries the scratchpad byte address of its block
// row's scale record (INT4 weights), read with its metadata. Widths are the largest of any
// configuration (tile index and value offset 20 bits as the descriptor fields, entries 8
// bits as tile_t). No logic.
package ri_wsd_pkg;
  import ri_cfg_pkg::*;

  localparam int unsigned TIDX_W = 20;  // tile index (wt_tiles field width)
  localparam int unsigned VOFF_W = 20;  // value byte offset (wt_val_bytes field width)
  localparam int unsigned COL_W = 16;  // stored column index
  localparam int unsigned ENT_W = 8;  // pass entry (tile_t.entry)
  localparam int unsigned BROW_W = 16;  // absolute block row (err_info[31:16])
  localparam int unsigned TPOS_W = 12;  // tile position in the block row (err_info[15:4])
  localparam int unsigned BOFF_W = 6;  // byte offset / byte count within a bundle
  localparam int unsigned NMB = 4;  // metadata buffers
  localparam int unsigned MBW = 2;  // metadata buffer index
  localparam int unsigned MWW = 3;  // word index within a metadata buffer

  // One (block row, K-slice) segment with at least one tile, or a marker-only segment
  // (null_seg) that carries the end markers of a job whose last segment is empty, or the
  // group end of a block row with no tile in the K-slice of a gend job.
  typedef struct packed {
    logic              null_seg;  // no tile: deliver one count-0 tile with the markers
    logic              gend;      // the segment ends a weight group: read its scale record
    logic [SPM_AW-1:0] saddr;     // with gend: byte address of the scale record
    logic [ENT_W-1:0]  entry;     // pass entry = accumulator entry
    logic [BROW_W-1:0] brow;      // absolute block row (error reports)
    logic [TIDX_W-1:0] tile;      // cursor: first tile of the segment
    logic [TPOS_W-1:0] tpos0;     // its position in the block row (error reports)
    logic [TIDX_W-1:0] tile_end;  // first tile of the next block row
    logic [VOFF_W-1:0] voff;      // cursor: value offset of the segment's first tile
    logic [VOFF_W-1:0] voff_end;  // value offset of the next block row
    logic [COL_W-1:0]  ncol;      // cursor: column index of the segment's first tile
    logic [15:0]       kc0;       // first tile column of the K-slice
    logic              job_last;  // entry br_hi of the job: markers on its last tile
    logic              pg_last;
    logic              buf_id;
    logic              bank;
    logic              epoch;     // pixel-group epoch of the cursor read
  } wsd_seg_t;

  // Cursor-table fields of one pass entry: the base cursor from the pointers of the block
  // row and the working cursor written back after each segment.
  typedef struct packed {
    logic [TIDX_W-1:0] tile0;     // first tile of the block row
    logic [VOFF_W-1:0] voff0;     // its value offset
    logic [TIDX_W-1:0] tile_end;  // first tile of the next block row
    logic [VOFF_W-1:0] voff_end;  // its value offset
  } wsd_base_t;

  typedef struct packed {
    logic [TIDX_W-1:0] tile;  // first tile not yet streamed
    logic [VOFF_W-1:0] voff;  // its value offset
    logic [COL_W-1:0]  ncol;  // its column index
  } wsd_work_t;

  // Cursor after a segment, written back to the working-cursor table.
  typedef struct packed {
    logic [ENT_W-1:0]  entry;
    logic [TIDX_W-1:0] tile;   // first tile not yet streamed
    logic [VOFF_W-1:0] voff;   // its value offset
    logic [COL_W-1:0]  ncol;   // its column index (the column that ended the segment)
    logic              epoch;  // epoch of the segment; a stale epoch does not validate
  } wsd_wb_t;

  // One tile of a bundle, before its values are attached.
  typedef struct packed {
    logic [15:0]       pattern;
    logic [4:0]        count;
    logic [3:0]        tcol;
    logic [ENT_W-1:0]  entry;
    logic              seg_last;
    logic              gend;
    logic              job_last;
    logic              pg_last;
    logic              buf_id;
    logic              bank;
    logic [BOFF_W-1:0] boff;      // first value byte within the bundle's value window
  } wsd_btile_t;

  // Bundle: consecutive tiles of one segment whose values fit one value window.
  typedef struct packed {
    logic [SPM_AW-1:0] addr;    // scratchpad byte address of the first value byte
    logic [BOFF_W:0]   nbytes;  // value bytes, 0..WSD_TPC * 16 (the value window)
    logic              cont;    // continues the previous bundle of its segment
  } wsd_bhdr_t;

  // Metadata read tag of the base-table load (pointers and first column indices).
  typedef enum logic [1:0] {
    LD_PTR_TILE = 2'd0,  // word with pointer bytes 0-3 (tile index) of a straddling pointer
    LD_PTR_VOFF = 2'd1,  // word with its bytes 4-7 (value offset)
    LD_COL0     = 2'd2,  // first column index of a block row
    LD_PTR_FULL = 2'd3   // word holding the whole pointer
  } wsd_ld_kind_e;

  // Pass and weight image a base table was loaded for.
  typedef struct packed {
    logic [15:0]       br;        // block row of entry 0
    logic [7:0]        cnt;       // entries
    logic [SPM_AW-1:0] ptr_base;  // pointer array
    logic [SPM_AW-1:0] col_base;  // column-index array
    logic [19:0]       tiles;     // stored tiles
    logic [19:0]       vbytes;    // value bytes
    logic [15:0]       kc_total;  // tile columns
  } wsd_tsig_t;

  typedef struct packed {
    logic [1:0]        kind;   // wsd_ld_kind_e
    logic [ENT_W:0]    index;  // pointer index 0..entries, or pass entry
    logic [SPM_AW-1:0] addr;   // scratchpad byte address of the item
  } wsd_ld_tag_t;

  // Tag of a column-index read issued on a value port.
  typedef struct packed {
    logic [MBW-1:0] slot;  // metadata buffer
    logic [MWW-1:0] widx;  // column word within the buffer
  } wsd_ctag_t;

  // Format-check report of one sub-unit (valid for one cycle).
  typedef struct packed {
    logic              valid;
    logic [3:0]        check;  // fmt_check_e
    logic [BROW_W-1:0] brow;
    logic [TPOS_W-1:0] tpos;
    logic [SPM_AW-1:0] addr;
  } wsd_ferr_t;

endpackage
