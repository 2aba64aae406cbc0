// ri_pkg: configuration-independent types shared by the units of Rialto-NPU.
// Descriptor, completion record, weight-format words, error classes, AXI stream IDs,
// scratchpad port map and the transaction structs passed between units. Packed structs
// list fields from the most significant bit down, so a struct cast from a little-endian
// memory image puts byte 0 in bits [7:0]. Configuration-dependent vectors (slot, lane and
// word arrays) are ports sized from ri_cfg_pkg, not struct fields.
package ri_pkg;
  import ri_cfg_pkg::*;

  // ---------------------------------------------------------------- descriptors
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_BITS = DESC_BYTES * 8;
  localparam int unsigned CPL_BYTES = 32;
  localparam int unsigned CPL_BITS = CPL_BYTES * 8;

  typedef enum logic [7:0] {
    OP_NOP     = 8'h00,  // rejected by the descriptor check (DESC error)
    OP_DMA     = 8'h01,
    OP_COMPUTE = 8'h02,
    OP_POOL    = 8'h03
  } opcode_e;

  typedef enum logic [1:0] {
    MODE_MATMUL    = 2'd0,
    MODE_CONV      = 2'd1,
    MODE_DEPTHWISE = 2'd2,
    MODE_RSVD      = 2'd3
  } cmp_mode_e;

  // Pooling reuses the compute layout; mode selects max, average or global average.
  localparam logic [1:0] POOL_MAX = 2'd0;
  localparam logic [1:0] POOL_AVG = 2'd1;
  localparam logic [1:0] POOL_GAVG = 2'd2;  // average over the whole input plane

  typedef enum logic [1:0] {
    ACT_NONE = 2'd0,
    ACT_RELU = 2'd1,
    ACT_CLIP = 2'd2,
    ACT_PWL  = 2'd3
  } act_e;

  localparam logic DT_INT8 = 1'b0;
  localparam logic DT_BF16 = 1'b1;

  // INT4 weights with per-group scales (formats chapter, INT4 weights): weight group size
  // G = 32 << wt_gsel K elements; codes above GSEL_MAX are rejected by the descriptor check.
  localparam int unsigned GSEL_MAX = 3;
  localparam int unsigned SCALE_REC_BYTES = 8;  // four BF16 scales per (block row, group)

  // FP8 fields of a compute command, word 0 [15:10] (formats chapter, FP8 layers); in a
  // DMA or pool command the same bits are reserved. A format bit is 0 E4M3, 1 E5M2.
  typedef struct packed {
    logic e5m2_inf;  // [15] with out_fp8 && out_e5m2: overflow to infinity, else saturate
    logic out_e5m2;  // [14] with out_fp8: output format
    logic out_fp8;   // [13] FP8 output, one byte per element (out_fmt must be 0)
    logic wt_e5m2;   // [12] with fp8: weight format
    logic act_e5m2;  // [11] with fp8: activation format
    logic fp8;       // [10] FP8 operands (dtype and wt_int4 must be 0)
  } fp8_w0_t;

  // Word 0, common to every opcode.
  typedef struct packed {
    logic [15:0] tag;        // [31:16] software tag, copied to the completion record
    logic [5:0]  rsvd;       // [15:10] compute: FP8 fields (fp8_w0_t); else must be zero
    logic        wait_prev;  // [9]     compute: wait for the earlier commands' writes
    logic        irq_en;     // [8]     raise the completion interrupt for this command
    logic [7:0]  opcode;     // [7:0]   opcode_e
  } desc_w0_t;

  typedef struct packed {
    logic [159:0] rsvd15_11;         // words 15..11, must be zero
    logic [11:0]  rsvd10;
    logic [19:0]  spm_plane_stride;  // word 10
    logic [11:0]  rsvd9;
    logic [19:0]  spm_row_stride;    // word 9
    logic [31:0]  ext_plane_stride;  // word 8
    logic [31:0]  ext_row_stride;    // word 7
    logic [15:0]  rsvd6;
    logic [15:0]  planes;            // word 6, >= 1
    logic [15:0]  rows;              // word 5 [31:16], >= 1
    logic [15:0]  row_bytes;         // word 5 [15:0], >= 1
    logic [11:0]  rsvd4;
    logic [19:0]  spm_addr;          // word 4, scratchpad byte address
    logic [23:0]  rsvd3;
    logic [7:0]   ext_addr_hi;       // word 3, external address bits 39:32
    logic [31:0]  ext_addr_lo;       // word 2
    logic [30:0]  rsvd1;
    logic         dir;               // word 1 [0]: 0 load (ext->spm), 1 store (spm->ext)
    desc_w0_t     w0;
  } dma_desc_t;

  typedef struct packed {
    logic [7:0]  ext_out_hi;     // word 15 [31:24]: ext_io: external output address [39:32]
    logic [7:0]  ext_in_hi;      // word 15 [23:16]: ext_io: external input address [39:32]
    logic [15:0] pad_value;      // word 15: INT8 pad in [7:0], BF16 pad in [15:0]
    logic [11:0] scale_pitch;    // word 14 [31:20]: INT4: bytes between block rows' scales
    logic [19:0] res_base;       // word 14: residual tensor, output layout
    logic [11:0] scale_base;     // word 13 [31:20]: INT4: scale table address / 256
    logic [19:0] param_base;     // word 13: per-channel parameter records
    logic [11:0] band_rows;      // word 12 [31:20]: ext_io: output rows per band
    logic [19:0] wt_val_bytes;   // word 12: value array length in bytes
    logic [11:0] out_buf_size;   // word 11 [31:20]: ext_io: bytes per output buffer / 256
    logic [19:0] wt_tiles;       // word 11: stored tiles in the image
    logic [11:0] in_buf_size;    // word 10 [31:20]: ext_io: bytes per input buffer / 256
    logic [19:0] wt_base;        // word 10: weight image base (pointer array)
    logic [11:0] out_buf;        // word 9 [31:20]: ext_io: output buffer 0 address / 256
    logic [19:0] out_row_pitch;  // word 9
    logic [15:0] out_pix_pitch;  // word 8 [31:16]
    logic [15:0] out_c;          // word 8 [15:0]: output channels M
    logic [15:0] out_w;          // word 7 [31:16]
    logic [15:0] out_h;          // word 7 [15:0]
    logic [11:0] out_base_hi;    // word 6 [31:20]: ext_io: external output address [31:20]
    logic [19:0] out_base;       // word 6: output base; ext_io: external address [19:0]
    logic [11:0] in_buf;         // word 5 [31:20]: ext_io: input buffer 0 address / 256
    logic [19:0] in_row_pitch;   // word 5
    logic [15:0] in_pix_pitch;   // word 4 [31:16]
    logic [15:0] in_c;           // word 4 [15:0]: input channels
    logic [15:0] in_w;           // word 3 [31:16]
    logic [15:0] in_h;           // word 3 [15:0]
    logic [11:0] in_base_hi;     // word 2 [31:20]: ext_io: external input address [31:20]
    logic [19:0] in_base;        // word 2: input base; ext_io: external address [19:0]
    logic [2:0]  pad_left;       // word 1 [31:29]
    logic [2:0]  pad_top;        // word 1 [28:26]
    logic [3:0]  dil;            // word 1 [25:22], 1..8
    logic [1:0]  stride;         // word 1 [21:20], 1 or 2
    logic [2:0]  kw;             // word 1 [19:17], 1..7
    logic [2:0]  kh;             // word 1 [16:14], 1..7
    logic        ext_io;         // word 1 [13]: input/output in external memory (bands)
    logic        residual_en;    // word 1 [12]
    logic [1:0]  act;            // word 1 [11:10]: act_e
    logic        out_fmt;        // word 1 [9]: 0 INT8, 1 BF16
    logic        dtype;          // word 1 [8]: DT_INT8 / DT_BF16
    logic [1:0]  rsvd1;          // word 1 [7:6]
    logic [2:0]  wt_gsel;        // word 1 [5:3]: INT4: group size G = 32 << wt_gsel (0..3)
    logic        wt_int4;        // word 1 [2]: INT4 weights with per-group BF16 scales
    logic [1:0]  mode;           // word 1 [1:0]: cmp_mode_e, or POOL_MAX/POOL_AVG
    desc_w0_t    w0;
  } cmp_desc_t;

  // ---------------------------------------------------------------- completion record
  typedef enum logic [7:0] {
    CPL_OK       = 8'd0,  // completed, no error
    CPL_POISONED = 8'd1,  // completed with poisoned data
    CPL_ABORTED  = 8'd2   // aborted by a command error
  } cpl_status_e;

  typedef struct packed {
    logic [31:0] nz_macs_hi;    // word 7
    logic [31:0] nz_macs_lo;    // word 6: non-zero weight slot issues x pixel lanes
    logic [31:0] cycles;        // word 5: cycles from dispatch to record write
    logic [31:0] poison_count;  // word 4: poisoned 64-bit lanes written
    logic [15:0] desc_index;    // word 3 [31:16]: ring index of the descriptor
    logic [7:0]  rsvd3;
    logic [7:0]  err_addr_hi;   // word 3 [7:0]
    logic [31:0] err_addr_lo;   // word 2
    logic [31:0] err_info;      // word 1: class-specific detail (see err_info layout)
    logic [7:0]  err_class;     // word 0 [31:24]: err_class_e of the first error
    logic [7:0]  status;        // word 0 [23:16]: cpl_status_e
    logic [15:0] tag;           // word 0 [15:0]
  } cpl_rec_t;

  // ---------------------------------------------------------------- errors
  typedef enum logic [3:0] {
    ERR_NONE      = 4'd0,
    // data errors: poison and continue by default, abort when the policy bit is set
    ERR_RD_BUS    = 4'd1,   // read SLVERR / DECERR
    ERR_RPOISON   = 4'd2,   // RPOISON on read data
    ERR_SPM_UE    = 4'd3,   // uncorrectable scratchpad word
    ERR_ACC_UE    = 4'd4,   // uncorrectable accumulator word
    ERR_FIFO_DATA = 4'd5,   // parity on a data field of an internal FIFO
    // command errors: the command aborts
    ERR_DESC      = 4'd6,   // descriptor field check
    ERR_FORMAT    = 4'd7,   // weight-format check
    ERR_WR_BUS    = 4'd8,   // write SLVERR / DECERR
    ERR_TIMEOUT   = 4'd9,   // read or write response watchdog
    ERR_FIFO_CTRL = 4'd10,  // parity on a control field of an internal FIFO
    ERR_SW_ABORT  = 4'd11,  // software abort
    // fatal: the block stops issuing until reset
    ERR_DQ_PARITY = 4'd12,  // descriptor queue parity
    ERR_CTRL_PAR  = 4'd13,  // parity on other control state
    ERR_HUNG      = 4'd14   // abort drain exceeded its limit
  } err_class_e;

  // Policy register bit per data-error class: 1 = abort the command instead of poisoning.
  localparam int unsigned POL_RD_BUS = 0;
  localparam int unsigned POL_RPOISON = 1;
  localparam int unsigned POL_SPM_UE = 2;
  localparam int unsigned POL_ACC_UE = 3;
  localparam int unsigned POL_FIFO_DATA = 4;
  localparam int unsigned POL_W = 5;

  typedef enum logic [3:0] {
    SRC_NONE  = 4'd0,
    SRC_CP    = 4'd1,
    SRC_DMA   = 4'd2,
    SRC_AXI   = 4'd3,
    SRC_WSD   = 4'd4,
    SRC_BSCH  = 4'd5,
    SRC_AWIN  = 4'd6,
    SRC_MAC   = 4'd7,
    SRC_ACC   = 4'd8,
    SRC_VPP   = 4'd9,
    SRC_SPM   = 4'd10,
    SRC_SCRUB = 4'd11,
    SRC_RAS   = 4'd12
  } err_src_e;

  // Format-check identifiers, carried in err_info[3:0] for ERR_FORMAT.
  typedef enum logic [3:0] {
    FMT_NONE       = 4'd0,
    FMT_POPCOUNT   = 4'd1,  // popcount(pattern) != count
    FMT_ZERO_COUNT = 4'd2,  // count == 0 (all-zero tiles must be absent)
    FMT_COL_RANGE  = 4'd3,  // column index >= KC
    FMT_COL_ORDER  = 4'd4,  // column index not strictly increasing in the block row
    FMT_PTR_ORDER  = 4'd5,  // block-row pointer decreasing
    FMT_PTR_BOUND  = 4'd6,  // pointer beyond wt_tiles / wt_val_bytes
    FMT_VAL_BYTES  = 4'd7,  // value bytes of a block row != pointer difference
    FMT_POISON     = 4'd8   // a pointer, header or column index arrived poisoned
  } fmt_check_e;

  // One error report from a unit. A unit raises valid for one cycle per error.
  typedef struct packed {
    logic              valid;
    logic [3:0]        cls;    // err_class_e
    logic [3:0]        src;    // err_src_e
    logic [AXI_AW-1:0] addr;   // faulting address (external or scratchpad byte address)
    logic [31:0]       info;   // FORMAT: {block row[31:16], tile offset in row[15:4], check[3:0]}
                               // ECC: {syndrome[15:8], sub-word[7:0]}
  } err_evt_t;

  // Report of an internal FIFO parity error detected in a cycle (errors chapter): a
  // control-field error is FIFO_CTRL (also when a data-field error comes with it), a
  // data-field error alone FIFO_DATA; address and detail are zero.
  function automatic err_evt_t fifo_par_report(input logic perr_ctrl, input logic perr_data,
                                               input logic [3:0] src);
    err_evt_t e;
    e       = '0;
    e.valid = perr_ctrl || perr_data;
    e.cls   = perr_ctrl ? ERR_FIFO_CTRL : ERR_FIFO_DATA;
    e.src   = src;
    return e;
  endfunction

  // Error report inputs of the command processor and the register file, by unit.
  localparam int unsigned ERRI_DMA = 0;
  localparam int unsigned ERRI_WSD = 1;
  localparam int unsigned ERRI_SPM = 2;
  localparam int unsigned ERRI_ACC = 3;
  localparam int unsigned ERRI_VPP = 4;
  localparam int unsigned ERRI_AWIN = 5;
  localparam int unsigned ERRI_BSCH = 6;
  localparam int unsigned ERRI_CP = 7;
  localparam int unsigned ERR_IN = 8;

  // ---------------------------------------------------------------- AXI
  typedef enum logic [AXI_IDW-1:0] {
    AXI_ID_FETCH = 4'd0,  // descriptor fetch (read)
    AXI_ID_CPL   = 4'd1,  // completion record (write)
    AXI_ID_LOAD0 = 4'd2,  // DMA load channel 0 (read)
    AXI_ID_LOAD1 = 4'd3,  // DMA load channel 1 (read)
    AXI_ID_STORE = 4'd4   // DMA store channel (write)
  } axi_id_e;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // ---------------------------------------------------------------- weight format
  typedef struct packed {
    logic [15:0] count;    // [31:16] non-zeros in the tile
    logic [15:0] pattern;  // [15:0]  element (r,c) is bit 15-(4r+c)
  } tile_hdr_t;

  typedef struct packed {
    logic [31:0] val_off;   // bytes [7:4]: value byte offset of the block row's first tile
    logic [31:0] tile_idx;  // bytes [3:0]: index of the block row's first stored tile
  } brow_ptr_t;

  // Per-output-channel parameter record, 16 bytes, at param_base + 16 * channel.
  // INT8 output (out_fmt 0). With BF16 operands mult holds the FP32 scale and shift is
  // unused (numerics chapter).
  typedef struct packed {
    logic [7:0]  res_zp;     // byte 15: residual zero point (INT8)
    logic [2:0]  rsvd14;
    logic [4:0]  res_shift;  // byte 14: residual right shift 0..31
    logic [15:0] res_mult;   // bytes 13..12: residual multiplier (signed)
    logic [7:0]  clip_hi;    // byte 11: clipped-ReLU upper bound (INT8)
    logic [7:0]  clip_lo;    // byte 10: clipped-ReLU lower bound (INT8)
    logic [7:0]  out_zp;     // byte 9:  output zero point (INT8)
    logic [1:0]  rsvd8;
    logic [5:0]  shift;      // byte 8:  requantization right shift 0..63
    logic [31:0] mult;       // bytes 7..4: multiplier (signed), FP32 scale for BF16 operands
    logic [31:0] bias;       // bytes 3..0: INT32 bias, or FP32 bias for BF16 operands
  } ch_param_t;
  // The same record read for a BF16 output (out_fmt 1).
  typedef struct packed {
    logic [31:0] rsvd;     // bytes 15..12
    logic [15:0] clip_hi;  // bytes 11..10: clipped-ReLU upper bound (BF16)
    logic [15:0] clip_lo;  // bytes 9..8: clipped-ReLU lower bound (BF16)
    logic [31:0] scale;    // bytes 7..4: FP32 output scale
    logic [31:0] bias;     // bytes 3..0: INT32 bias, or FP32 bias for BF16 operands
  } ch_param_bf16_t;
  localparam int unsigned CH_PARAM_BYTES = 16;

  // Activation table entry (PWL), 8 bytes, 64 entries at param_base + 16 * out_c.
  // INT8 output: breakpoint INT16, slope signed Q8.8, offset INT16. BF16 output: all
  // three BF16. Segment = number of entries 1..63 whose breakpoint is <= the input.
  typedef struct packed {
    logic [15:0] rsvd;    // bytes 7..6
    logic [15:0] offset;  // bytes 5..4
    logic [15:0] slope;   // bytes 3..2
    logic [15:0] bp;      // bytes 1..0: breakpoint (ignored for entry 0)
  } pwl_ent_t;
  localparam int unsigned PWL_ENTRIES = 64;
  localparam int unsigned PWL_ENT_BYTES = 8;

  // ---------------------------------------------------------------- scratchpad ports
  // Requester port indices of ri_spm_top. The scrubber is internal to the scratchpad.
  localparam int unsigned SPM_P_DMA_RD = 0;  // DMA store reads the scratchpad
  localparam int unsigned SPM_P_DMA_WR = 1;  // DMA load writes the scratchpad
  localparam int unsigned SPM_P_WMETA = 2;  // weight pointers and headers
  localparam int unsigned SPM_P_WVAL0 = 3;  // weight values (even fresh words), column idx
  localparam int unsigned SPM_P_WVAL1 = 4;  // weight values (odd fresh words), column idx
  localparam int unsigned SPM_P_WIN = 5;  // activation window fill
  localparam int unsigned SPM_P_VPP_RD = 6;  // post-processor parameters, residual
  localparam int unsigned SPM_P_VPP_WR = 7;  // post-processor output writes
  localparam int unsigned SPM_PORTS = 8;  // external requester ports
  localparam int unsigned SPM_REQS = 9;  // requesters per bank arbiter (+ scrubber)
  localparam int unsigned SPM_P_SCRUB = 8;

  // ---------------------------------------------------------------- CSR <-> core
  // Register-file contents seen by the core domain (levels, stable between writes).
  typedef struct packed {
    logic              enable;          // CTRL.ENABLE: fetch and execute descriptors
    logic              stop_on_error;   // CTRL.STOP_ON_ERR: stop the queue after an abort
    logic [AXI_AW-1:0] ring_base;       // descriptor ring base, 64-byte aligned
    logic [3:0]        ring_log2;       // ring entries = 2^ring_log2, 1..15
    logic [15:0]       ring_prod;       // producer index (doorbell)
    logic [AXI_AW-1:0] cpl_base;        // completion ring base, 32-byte aligned
    logic [POL_W-1:0]  err_policy;      // abort-instead-of-poison bit per data error
    logic [31:0]       wdog_rd_limit;   // cycles a read may stay outstanding (0 = off)
    logic [31:0]       wdog_wr_limit;   // cycles a write response may take (0 = off)
    logic [31:0]       drain_limit;     // cycles an abort drain may take before HUNG
    logic              scrub_en;
    logic [23:0]       scrub_interval;  // cycles between scrubber reads
    logic [7:0]        starve_limit;    // cycles before a waiting requester is promoted
    logic [15:0]       ce_threshold;    // corrected-error count raising o_irq_ce
    logic [3:0]        inj_target;      // inj_target_e
    logic              inj_every;       // 0: next access only, 1: every access
    logic              inj_arm;         // injection armed
    logic [72:0]       inj_mask;        // codeword bits to flip: data, poison, check bits
  } csr_t;

  // One-cycle command pulses from the register file to the core.
  typedef struct packed {
    logic resume;     // restart a queue stopped after an error
    logic sw_abort;   // abort the running command
    logic doorbell;   // ring_prod was written
    logic err_clear;  // clear the first-error capture
  } csr_pulse_t;

  typedef enum logic [3:0] {
    INJ_NONE  = 4'd0,
    INJ_SPM   = 4'd1,   // next scratchpad write: flip inj_mask in the stored sub-word
    INJ_ACC   = 4'd2,   // next accumulator write
    INJ_DQ    = 4'd3,   // next descriptor queue write (parity)
    INJ_FIFO  = 4'd4,   // next internal data FIFO write (parity)
    INJ_RDATA = 4'd5    // next AXI read response beat data
  } inj_target_e;

  // ---------------------------------------------------------------- internal FIFO IDs
  // INJ_FIFO names one parity-protected storage by inj_mask[FIFO_ID_W-1:0] and the field
  // by inj_mask[INJ_FIFO_CTRL_BIT] (0 data, 1 control); a storage with one field takes
  // either value. IDs run without gaps from 0 to FIFO_IDS - 1, grouped by unit; the
  // register file refuses to arm an INJ_FIFO injection naming an ID >= FIFO_IDS
  // (errors chapter, Internal FIFO parity; register chapter, INJ_CTRL).
  localparam int unsigned FIFO_ID_W = 6;
  localparam int unsigned INJ_FIFO_CTRL_BIT = 6;
  typedef logic [FIFO_ID_W-1:0] fifo_id_t;
  localparam fifo_id_t FID_CP_FILL = 6'd0;  // loop-nest window-fill queue
  localparam fifo_id_t FID_CP_WJOB = 6'd1;  // loop-nest weight-job queue
  localparam fifo_id_t FID_CP_VJOB = 6'd2;  // loop-nest post-processor job queue
  localparam fifo_id_t FID_WSD_TQ = 6'd3;  // decoder tile queue
  localparam fifo_id_t FID_WSD_VAL = 6'd4;  // decoder value slots
  localparam fifo_id_t FID_WSD_SEG = 6'd5;  // decoder segment queue
  localparam fifo_id_t FID_WSD_META = 6'd6;  // decoder metadata buffers
  localparam fifo_id_t FID_WSD_MTAG = 6'd7;  // decoder metadata read-tag queue
  localparam fifo_id_t FID_WSD_VTAG = 6'd8;  // decoder value read-tag queue
  localparam fifo_id_t FID_WSD_OWN = 6'd9;  // decoder port owner queues
  localparam fifo_id_t FID_WSD_CUR = 6'd10;  // decoder cursor tables
  localparam fifo_id_t FID_AWIN_FILL = 6'd11;  // window fill command queue
  localparam fifo_id_t FID_AWIN_REQ = 6'd12;  // window read request queue
  localparam fifo_id_t FID_BSCH_GQ = 6'd13;  // scheduler group queue
  localparam fifo_id_t FID_BSCH_TQ = 6'd14;  // scheduler tile queue
  localparam fifo_id_t FID_ACC_ERRQ = 6'd15;  // accumulator error-report queue
  localparam fifo_id_t FID_VPP_PRM = 6'd16;  // post-processor parameter response FIFO
  localparam fifo_id_t FID_VPP_RES = 6'd17;  // post-processor residual word buffers
  localparam fifo_id_t FID_VPP_PEND = 6'd18;  // post-processor pending output words
  localparam fifo_id_t FID_VPP_PWL = 6'd19;  // post-processor PWL table
  localparam fifo_id_t FID_VPP_DRAIN = 6'd20;  // post-processor drain buffer
  localparam fifo_id_t FID_DMA_LOAD = 6'd21;  // DMA reorder-buffer beats, read trackers
  localparam fifo_id_t FID_DMA_STORE = 6'd22;  // DMA store W buffer
  localparam fifo_id_t FID_DMA_FETCH = 6'd23;  // DMA descriptor-fetch return buffer
  localparam fifo_id_t FID_DMA_ROW = 6'd24;  // DMA row job FIFO
  localparam fifo_id_t FID_DMA_RALN = 6'd25;  // DMA realigner job FIFO
  localparam fifo_id_t FID_DMA_SRSP = 6'd26;  // DMA store scratchpad response FIFO
  localparam fifo_id_t FID_DMA_BTRK = 6'd27;  // DMA store B tracker
  localparam fifo_id_t FID_DMA_WORD = 6'd28;  // DMA W-order FIFO
  localparam fifo_id_t FID_WSD_SCQ = 6'd29;  // decoder scale-record queue (INT4)
  localparam fifo_id_t FID_BSCH_SCB = 6'd30;  // scheduler scale-record buffer (INT4)
  localparam fifo_id_t FID_DMA_CREQ = 6'd31;  // DMA client request FIFOs (fetch, record)
  localparam fifo_id_t FID_DMA_CPLB = 6'd32;  // DMA completion B buffer
  localparam fifo_id_t FID_DMA_WDOG = 6'd33;  // DMA watchdog issue-time FIFOs
  localparam fifo_id_t FID_WSD_CURV = 6'd34;  // decoder cursor valid bits
  localparam fifo_id_t FID_WSD_EPOCH = 6'd35;  // decoder command epoch
  localparam int unsigned FIFO_IDS = 36;  // IDs 0 .. FIFO_IDS - 1 name a storage

  /* verilator lint_off UNUSEDSIGNAL */  // the ID and field bits of the mask only
  function automatic fifo_id_t inj_fifo_id(input logic [72:0] mask);
    return mask[FIFO_ID_W-1:0];
  endfunction

  function automatic logic inj_fifo_ctrl(input logic [72:0] mask);
    return mask[INJ_FIFO_CTRL_BIT];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Command-processor status to the register file.
  typedef struct packed {
    logic        busy;        // a command is executing
    logic        stopped;     // the queue stopped after an error (resume restarts it)
    logic        fatal;       // fatal error seen; reset needed
    logic [15:0] cons_index;  // consumer index: descriptors completed
    logic [7:0]  dq_count;    // descriptors held in the queue
    logic [15:0] cur_tag;     // tag of the executing command
    // Band streaming barrier waits (levels, one cycle per waiting cycle; dataflow chapter):
    logic        bar_load;    // a band load waits for an empty input buffer
    logic        bar_in;      // compute waits for a full input buffer
    logic        bar_out;     // compute waits for an empty output buffer
    logic        bar_store;   // a band store waits for a full output buffer
  } cp_sts_t;

  // One-cycle events to the register file.
  typedef struct packed {
    logic done;      // a completion record with irq_en was written
    logic cmd_err;   // a command completed with status ABORTED
    logic fatal;     // fatal error
    logic inj_done;  // an armed single injection was applied
  } cp_evt_t;

  // ---------------------------------------------------------------- DMA task
  typedef struct packed {
    logic              dir;               // 0 load (ext->spm), 1 store (spm->ext)
    logic [AXI_AW-1:0] ext_addr;
    logic [SPM_AW-1:0] spm_addr;
    logic [15:0]       row_bytes;
    logic [15:0]       rows;
    logic [15:0]       planes;
    logic [31:0]       ext_row_stride;
    logic [31:0]       ext_plane_stride;
    logic [SPM_AW-1:0] spm_row_stride;
    logic [SPM_AW-1:0] spm_plane_stride;
  } dma_task_t;

  typedef struct packed {
    logic [3:0]        err_cls;       // ERR_NONE or the first error of the task
    logic [AXI_AW-1:0] err_addr;
    logic [31:0]       poison_count;  // poisoned 64-bit lanes written by the task
  } dma_done_t;

  // ---------------------------------------------------------------- layer (CP -> units)
  // Decoded compute/pool descriptor plus derived sizes; stable while o_layer_valid.
  typedef struct packed {
    logic [1:0]        mode;           // cmp_mode_e (compute) or POOL_* (pool)
    logic              is_pool;
    logic              dtype;
    logic              out_fmt;
    logic [1:0]        act;
    logic              residual_en;
    logic [2:0]        kh;
    logic [2:0]        kw;
    logic [1:0]        stride;
    logic [3:0]        dil;
    logic [2:0]        pad_top;
    logic [2:0]        pad_left;
    logic [15:0]       pad_value;
    logic [SPM_AW-1:0] in_base;
    logic [15:0]       in_h;
    logic [15:0]       in_w;
    logic [15:0]       in_c;
    logic [15:0]       cp;             // in_c rounded up to a multiple of 4
    logic [15:0]       in_pix_pitch;
    logic [SPM_AW-1:0] in_row_pitch;
    logic [SPM_AW-1:0] out_base;
    logic [15:0]       out_h;
    logic [15:0]       out_w;
    logic [15:0]       out_c;
    logic [15:0]       out_pix_pitch;
    logic [SPM_AW-1:0] out_row_pitch;
    logic [SPM_AW-1:0] wt_ptr_base;    // = wt_base
    logic [SPM_AW-1:0] wt_hdr_base;    // = wt_base + 8 * (br_total + 1)
    logic [SPM_AW-1:0] wt_col_base;    // = wt_hdr_base + 4 * wt_tiles
    logic [SPM_AW-1:0] wt_val_base;    // = wt_col_base + 2 * wt_tiles rounded up to 4
    logic [19:0]       wt_tiles;
    logic [19:0]       wt_val_bytes;
    logic [15:0]       br_total;       // block rows = ceil(M / 4)
    logic [15:0]       kc_total;       // tile columns = kh * kw * cp / 4
    logic [SPM_AW-1:0] param_base;
    logic [SPM_AW-1:0] res_base;
    // INT4 weights (formats chapter, INT4 weights; dataflow chapter, Weight groups):
    logic              wt_int4;        // values are nibbles; accumulators hold two words
    logic [1:0]        gsel;           // G = 32 << gsel K elements
    logic [SPM_AW-1:0] scale_base;     // scale table byte address (= 256 * descriptor field)
    logic [11:0]       scale_pitch;    // bytes between block rows' scale records
    logic [4:0]        ks_cols;        // tile columns per K-slice: WIN_CH/4 (INT8 operands),
                                       // WIN_CH/8 (BF16); INT4: min(G/4, that)
    logic              fp_acc;         // accumulators drained are binary32 (BF16, INT4 or
                                       // FP8 operands)
    // FP8 (formats chapter, FP8 layers); with fp8 set, dtype and wt_int4 are 0 and values
    // are one byte, as for INT8; ks_cols is then WIN_CH/4:
    logic              fp8;            // FP8 operands
    logic              act_e5m2;       // with fp8: activation format, 0 E4M3, 1 E5M2
    logic              wt_e5m2;        // with fp8: weight format, 0 E4M3, 1 E5M2
    logic              out_fp8;        // FP8 output, one byte per element
    logic              out_e5m2;       // with out_fp8: output format, 0 E4M3, 1 E5M2
    logic              e5m2_inf;       // with out_fp8 && out_e5m2: overflow gives infinity
  } layer_t;

  // Window fill command (CP -> activation window). One per (pixel group, K-slice).
  typedef struct packed {
    logic [SPM_AW-1:0] in_base;  // address of input pixel (0, 0) for this fill (band base)
    logic              buf_id;   // window buffer to fill
    logic [15:0]       oy0;      // output row of the group's first pixel
    logic [15:0]       ox0;      // output column of the group's first pixel
    logic [4:0]        npix;     // valid pixels in the group, 1..NUM_LANES
    logic [2:0]        ky0;      // tap of the slice's first K element
    logic [2:0]        kx0;
    logic [15:0]       ci0;      // input channel of the slice's first K element
  } win_fill_t;

  // Weight job (CP -> weight stream decoder). One per (pixel group, K-slice).
  typedef struct packed {
    logic        cmd_first;  // first weight job of the command: reload the base table
    logic        pg_first;   // first K-slice of the pixel group: reload the cursors
    logic        pg_last;    // last K-slice of the pixel group: bank complete after it
    logic [15:0] kc0;        // first tile column of the K-slice
    logic [15:0] br_base;    // absolute block row of pass entry 0
    logic [7:0]  br_lo;      // first pass entry streamed (depthwise restricts the range)
    logic [7:0]  br_hi;      // last pass entry streamed, inclusive
    logic [7:0]  br_cnt;     // pass entries whose cursors are reloaded at pg_first, 1..
    logic        buf_id;     // window buffer holding the K-slice
    logic        bank;       // accumulator bank of the pixel group
    logic        gend;       // INT4: the K-slice ends its weight group (or is the last)
    logic [15:0] grp;        // INT4: weight group index of the K-slice (kc0 * 4 / G)
  } wsd_job_t;

  // Tile (weight stream decoder -> bitmap scheduler). Values are packed in bitmap order;
  // INT8 uses bits [7:0] of each value, BF16 all 16. Poison is per value: poison[j] goes
  // with vals[j] (zero beyond count unless a parity error sets every bit).
  typedef struct packed {
    logic [15:0]       pattern;
    logic [4:0]        count;     // 0 only for a marker-only tile (null)
    logic [3:0]        tcol;      // tile column relative to the K-slice start
    logic [7:0]        entry;     // block row within the pass = accumulator entry
    logic              seg_last;  // last tile of the (block row, K-slice) segment
    logic              gend;      // INT4, with seg_last: the segment ends a weight group
    logic              job_last;  // last tile of the job: window buffer released after it
    logic              pg_last;   // last tile of the pixel group: bank complete after it
    logic              buf_id;
    logic              bank;
    logic [15:0]       poison;    // poison[j]: value j came from a poisoned 64-bit sub-word
    logic [15:0][15:0] vals;      // INT8 [7:0], BF16 [15:0], INT4 [3:0] (two's complement)
  } tile_t;

  // Scale record of one group-end segment (weight stream decoder -> bitmap scheduler), one
  // per tile with seg_last && gend, in tile order: the four BF16 scales of the block row
  // (channel 4b + r in scale[r]) for the weight group that the segment ends.
  typedef struct packed {
    logic             poison;  // the record was read poisoned
    logic [7:0]       entry;   // accumulator entry of the segment (checked, not used)
    logic [3:0][15:0] scale;
  } wsc_t;

  // Slot group side information (bitmap scheduler -> window, MAC, accumulator).
  typedef struct packed {
    logic             buf_id;     // window buffer read at the select stage
    logic             bank;       // accumulator bank
    logic [7:0]       entry;      // accumulator entry (block row within the pass)
    logic             job_last;   // last group of the job: release the window buffer
    logic             pg_last;    // last group of the pixel group: bank complete
    logic             dtype;
    logic             marker;     // no valid slot: carries markers only
    // Sensor-hub BF16 only (one product per lane and cycle); zero otherwise:
    logic [1:0]       bpos;       // column position c of the product in BF16 slot 0
    logic             qlast;      // last product of its quad: the quad sum is complete
    // INT4 weights (dataflow chapter, Weight groups); zero otherwise:
    logic             int4;       // the entry holds a group partial and a running sum
    logic             gend;       // the group closes a segment that ends a weight group:
                                  // fold every present partial of the entry into its sum
    logic             sc_poison;  // with gend: the scale record is poisoned
    logic [3:0][15:0] scale;      // with gend: BF16 scale of row r in scale[r]
    // FP8 operands (dataflow chapter, Slot grouping (FP8)); dtype is DT_INT8 with fp8.
    // Sensor-hub FP8 also uses bpos (2h: first column position of half h) and qlast:
    logic             fp8;        // FP8 group: FP8 slot j on INT8 slot index 2j
    logic             act_e5m2;   // with fp8: activation format, 0 E4M3, 1 E5M2
    logic             wt_e5m2;    // with fp8: weight format, 0 E4M3, 1 E5M2
  } grp_t;

  // Post-processor job (CP -> vector post-processor). One per (pass, pixel group).
  typedef struct packed {
    logic [SPM_AW-1:0] out_base;  // address of output pixel (0, 0) for this job (band base)
    logic              bank;      // accumulator bank to drain
    logic [15:0]       oy0;       // output row of the group's first pixel
    logic [15:0]       ox0;       // output column of the group's first pixel
    logic [4:0]        npix;      // valid pixels, 1..NUM_LANES
    logic [7:0]        nent;      // entries (block rows) of the pass, 1..
    logic [15:0]       ch0;       // first output channel of the pass
    logic              pool;      // pool command: elements come from the pooling reader, not a bank
  } vpp_job_t;

endpackage
