// ri_cfg_pkg: shipped configurations of Rialto-NPU and every width derived from them.
// A configuration is a packed struct parameter (CFG) passed to every unit; ri_npu_top
// selects it from its integer CONFIG parameter with cfg_select(). The helper functions
// derive all configuration-dependent widths so units never recompute them by hand.
// No logic; elaboration checks live in cfg_check(), called by ri_npu_top.
package ri_cfg_pkg;

  // Configuration identifiers for ri_npu_top's CONFIG parameter.
  localparam int unsigned CONFIG_VISION = 0;
  localparam int unsigned CONFIG_SENSOR = 1;

  typedef struct packed {
    int unsigned NUM_SLOTS;   // weight slots (array rows), INT8 MACs per lane
    int unsigned NUM_LANES;   // pixel lanes (array columns)
    int unsigned WIN_CH;      // INT8 K elements per window buffer (one K-slice)
    int unsigned WSD_TPC;     // tiles per cycle from the weight stream decoder
    int unsigned SPM_BYTES;   // scratchpad capacity in bytes
    int unsigned SPM_BANKS;   // scratchpad banks (word interleaved)
    int unsigned WORD_BITS;   // scratchpad word = AXI data width
    int unsigned ACC_BYTES;   // accumulator buffer data capacity in bytes (both banks)
    int unsigned ACC_BANKS;   // accumulator ping-pong banks
    int unsigned AXI_MAX_RD;  // outstanding read bursts, total
    int unsigned AXI_MAX_WR;  // outstanding write bursts, total
    int unsigned DQ_DEPTH;    // descriptor queue entries
    int unsigned ROB_BEATS;   // read reorder buffer beats
  } cfg_t;

  localparam cfg_t CFG_VISION = '{
      NUM_SLOTS: 32,
      NUM_LANES: 16,
      WIN_CH: 64,
      WSD_TPC: 4,
      SPM_BYTES: 1048576,
      SPM_BANKS: 16,
      WORD_BITS: 256,
      ACC_BYTES: 65536,
      ACC_BANKS: 2,
      AXI_MAX_RD: 32,
      AXI_MAX_WR: 16,
      DQ_DEPTH: 16,
      ROB_BEATS: 256
  };

  localparam cfg_t CFG_SENSOR = '{
      NUM_SLOTS: 4,
      NUM_LANES: 4,
      WIN_CH: 16,
      WSD_TPC: 2,
      SPM_BYTES: 32768,
      SPM_BANKS: 4,
      WORD_BITS: 64,
      ACC_BYTES: 4096,
      ACC_BANKS: 2,
      AXI_MAX_RD: 4,
      AXI_MAX_WR: 2,
      DQ_DEPTH: 4,
      ROB_BEATS: 64
  };

  // Fixed, configuration-independent widths.
  localparam int unsigned AXI_AW = 40;  // AXI byte address
  localparam int unsigned AXI_IDW = 4;  // AXI ID
  localparam int unsigned AXI_LENW = 8;  // AXI LEN
  localparam int unsigned MAX_BURST = 16;  // beats per INCR burst
  localparam int unsigned SPM_AW = 20;  // scratchpad byte address in descriptors/structs
  localparam int unsigned SUB_BITS = 64;  // SECDED / poison granule
  localparam int unsigned SUB_CHK = 8;  // SECDED check bits per 64-bit sub-word
  localparam int unsigned ACC_DW = 32;  // accumulator data bits
  localparam int unsigned ACC_CHK = 7;  // SECDED check bits per {32 data, 1 poison}
  localparam int unsigned TILE_DIM = 4;  // weight tile is TILE_DIM x TILE_DIM
  localparam int unsigned TILE_ELEMS = 16;  // elements per tile
  localparam int unsigned ACC_ROWS = 4;  // accumulator rows per entry (one block row)
  localparam int unsigned SPM_RD_LAT = 3;  // scratchpad read latency, grant to response
  localparam int unsigned AWIN_SEL_LAT = 1;  // window select stage
  localparam int unsigned MAC_LAT = 3;  // MAC array pipeline stages
  localparam int unsigned ACC_DRAIN_LAT = 3;  // accumulator drain read latency
  localparam int unsigned ACC_BRED_LAT = 5;  // BF16 quad reduction: operand register + 4

  // Derived widths.
  function automatic int unsigned clog2(input int unsigned v);
    int unsigned r;
    r = 0;
    while ((1 << r) < v) r++;
    return (r == 0) ? 1 : r;
  endfunction

  function automatic int unsigned word_bytes(input cfg_t c);
    return c.WORD_BITS / 8;
  endfunction
  function automatic int unsigned subwords(input cfg_t c);
    return c.WORD_BITS / SUB_BITS;
  endfunction
  function automatic int unsigned spm_words(input cfg_t c);
    return c.SPM_BYTES / word_bytes(c);
  endfunction
  function automatic int unsigned spm_waddr_w(input cfg_t c);
    return clog2(spm_words(c));
  endfunction
  function automatic int unsigned spm_bank_w(input cfg_t c);
    return clog2(c.SPM_BANKS);
  endfunction
  function automatic int unsigned spm_bank_depth(input cfg_t c);
    return spm_words(c) / c.SPM_BANKS;
  endfunction
  function automatic int unsigned kslice_cols(input cfg_t c);
    return c.WIN_CH / TILE_DIM;  // tile columns per K-slice (INT8)
  endfunction
  function automatic int unsigned kcol_w(input cfg_t c);
    return clog2(c.WIN_CH);  // window column select width
  endfunction
  function automatic int unsigned acc_entry_words(input cfg_t c);
    return ACC_ROWS * c.NUM_LANES;
  endfunction
  function automatic int unsigned acc_entries(input cfg_t c);
    // entries per bank: one entry = one block row x one pixel group
    return c.ACC_BYTES / c.ACC_BANKS / (acc_entry_words(c) * 4);
  endfunction
  function automatic int unsigned acc_entry_w(input cfg_t c);
    return clog2(acc_entries(c));
  endfunction
  function automatic int unsigned pass_channels(input cfg_t c);
    return acc_entries(c) * ACC_ROWS;
  endfunction
  function automatic int unsigned rob_w(input cfg_t c);
    return clog2(c.ROB_BEATS);
  endfunction

  function automatic cfg_t cfg_select(input int unsigned config_id);
    return (config_id == CONFIG_SENSOR) ? CFG_SENSOR : CFG_VISION;
  endfunction

  // Elaboration check: returns 1 when the configuration is supported.
  function automatic bit cfg_check(input cfg_t c);
    bit ok;
    ok = 1'b1;
    if (c.WORD_BITS != 64 && c.WORD_BITS != 128 && c.WORD_BITS != 256) ok = 1'b0;
    if ((c.SPM_BANKS & (c.SPM_BANKS - 1)) != 0) ok = 1'b0;
    if ((c.SPM_BYTES & (c.SPM_BYTES - 1)) != 0) ok = 1'b0;
    if (c.SPM_BYTES > (1 << SPM_AW)) ok = 1'b0;
    if (c.WIN_CH % TILE_DIM != 0 || c.WIN_CH < 8) ok = 1'b0;
    if (c.NUM_SLOTS % TILE_DIM != 0) ok = 1'b0;
    if (c.ACC_BANKS != 2) ok = 1'b0;
    if (c.ROB_BEATS < MAX_BURST * 2) ok = 1'b0;
    if (c.AXI_MAX_RD < 1 || c.AXI_MAX_WR < 1 || c.DQ_DEPTH < 2) ok = 1'b0;
    if (c.WSD_TPC < 1 || c.WSD_TPC > 4) ok = 1'b0;
    return ok;
  endfunction

endpackage
