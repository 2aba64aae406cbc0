// ri_ras_pkg: types and register field positions private to the RAS unit: the register
// access carried from the APB domain to the core-domain register file and its response,
// the reset states of that link, and the bit positions of register fields that ri_reg_pkg
// does not name. The register chapter of the specification and the C header mirror these
// positions. No logic.
package ri_ras_pkg;

  localparam int unsigned APB_AW = 12;  // APB byte address within the 4 KiB window
  localparam int unsigned APB_DW = 32;  // APB data width

  // One register access, APB domain to core domain.
  typedef struct packed {
    logic [APB_AW-1:0]   addr;   // byte offset
    logic                write;  // 1 write, 0 read
    logic [APB_DW-1:0]   wdata;  // write data
    logic [APB_DW/8-1:0] strb;   // byte strobes of a write
  } ras_req_t;

  // Its response, core domain to APB domain.
  typedef struct packed {
    logic [APB_DW-1:0] rdata;  // read data (zero for writes and errors)
    logic              error;  // PSLVERR
  } ras_rsp_t;

  // Reset state of the register-access link (both CDCs), APB side (ri_ras_top). The state
  // is the link code sent to the core side: a Gray sequence (one bit changes per step,
  // except the jump to LNK_ENTER while both resets are low); bit 0 is the link-reset
  // request, bit 1 resets the request CDC's APB side.
  typedef enum logic [1:0] {
    LNK_UP    = 2'b00,  // link up: the APB front end may issue accesses
    LNK_ENTER = 2'b01,  // request: waiting for the core side's echo of this code
    LNK_HOLD  = 2'b11,  // core side in link reset: APB side of the request CDC reset too
    LNK_LEAVE = 2'b10   // core side released: waiting for its echo of this code
  } lnk_state_e;

  // CFG0: configuration, array and queue.
  localparam int unsigned CFG0_SLOTS_LSB = 0;  // [7:0]   weight slots
  localparam int unsigned CFG0_LANES_LSB = 8;  // [15:8]  pixel lanes
  localparam int unsigned CFG0_BANKS_LSB = 16;  // [23:16] scratchpad banks
  localparam int unsigned CFG0_DQ_LSB = 24;  // [31:24] descriptor queue entries

  // CFG1: memories and bus.
  localparam int unsigned CFG1_SPM_KIB_LSB = 0;  // [15:0]  scratchpad KiB
  localparam int unsigned CFG1_ACC_KIB_LSB = 16;  // [23:16] accumulator buffer KiB
  localparam int unsigned CFG1_AXI_BY_LSB = 24;  // [31:24] AXI data bytes

  // STATUS.
  localparam int unsigned STS_BUSY = 0;
  localparam int unsigned STS_STOPPED = 1;
  localparam int unsigned STS_FATAL = 2;
  localparam int unsigned STS_DQ_LSB = 8;  // [15:8]  descriptors queued
  localparam int unsigned STS_TAG_LSB = 16;  // [31:16] tag of the executing command

  // ERR_FIRST0.
  localparam int unsigned EF0_VALID = 0;  // an error is captured
  localparam int unsigned EF0_MULTI = 1;  // a further error was reported meanwhile
  localparam int unsigned EF0_LOST = 2;  // a unit dropped a report (its queue was full)
  localparam int unsigned EF0_CLS_LSB = 8;  // [11:8]  err_class_e
  localparam int unsigned EF0_SRC_LSB = 12;  // [15:12] err_src_e
  // ERR_FIRST2.
  localparam int unsigned EF2_ADDR_LSB = 0;  // [7:0]   address bits 39:32
  localparam int unsigned EF2_TAG_LSB = 16;  // [31:16] tag of the executing command

  // ERR_CLEAR.
  localparam int unsigned ECLR_CAPTURE = 0;  // clear the first-error capture
  localparam int unsigned ECLR_CE = 1;  // clear both corrected-error counters

  // Register widths.
  localparam int unsigned RING_BASE_ALIGN = 6;  // descriptor ring base: 64-byte aligned
  localparam int unsigned CPL_BASE_ALIGN = 5;  // completion ring base: 32-byte aligned
  localparam int unsigned ADDR_HI_W = 8;  // address bits 39:32
  localparam int unsigned IRQ_W = 4;  // interrupt status / enable bits
  localparam int unsigned INJ_TARGET_W = 4;

  // Barrier-wait counters PERF_BAR_LOAD/IN/OUT/STORE: byte offsets (register chapter) and
  // index of each in the counter array.
  localparam logic [11:0] OFS_PERF_BAR_LOAD = 12'h0D0;  // RO band load waits
  localparam logic [11:0] OFS_PERF_BAR_IN = 12'h0D4;  // RO compute waits, input buffer
  localparam logic [11:0] OFS_PERF_BAR_OUT = 12'h0D8;  // RO compute waits, output buffer
  localparam logic [11:0] OFS_PERF_BAR_STORE = 12'h0DC;  // RO band store waits
  localparam int unsigned NUM_BAR = 4;
  localparam int unsigned BAR_LOAD = 0;  // a band load waits for an empty input buffer
  localparam int unsigned BAR_IN = 1;  // compute waits for a full input buffer
  localparam int unsigned BAR_OUT = 2;  // compute waits for an empty output buffer
  localparam int unsigned BAR_STORE = 3;  // a band store waits for a full output buffer

  // Reset values.
  localparam logic [3:0] RST_RING_LOG2 = 4'd4;  // 16 descriptors
  localparam logic [31:0] RST_WDOG = 32'd4096;
  localparam logic [31:0] RST_DRAIN = 32'd65536;
  localparam logic [23:0] RST_SCRUB_INTV = 24'd1024;
  localparam logic [7:0] RST_STARVE = 8'd16;
  localparam logic [15:0] RST_CE_THRESH = 16'd1;

endpackage
