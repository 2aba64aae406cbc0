// ri_cp_pkg: types shared by the submodules of the command processor: the descriptor
// queue entry, the checked command handed from the descriptor check to the execution
// sequencer, the err_info codes of descriptor (DESC) errors, and the error-class
// functions, event and per-command record types of the execution sequencer.
package ri_cp_pkg;
  import ri_cfg_pkg::*;
  import ri_pkg::*;

  // ---------------------------------------------------------------- descriptor queue
  localparam int unsigned DESC_WORDS = DESC_BYTES / 4;  // 32-bit words per descriptor
  localparam int unsigned PAR_GRAN = 32;  // bits per parity bit

  // Fetch status of a queued descriptor.
  typedef struct packed {
    logic poison;   // a beat of the descriptor arrived poisoned
    logic bus_err;  // a beat of the descriptor was answered with SLVERR or DECERR
  } dq_flags_t;

  typedef struct packed {
    dq_flags_t            flags;
    logic [DESC_BITS-1:0] desc;
  } dq_entry_t;

  localparam int unsigned DQ_DATA_W = $bits(dq_entry_t);
  localparam int unsigned DQ_PGROUPS = DESC_WORDS + 1;  // 16 words + the flag group
  localparam int unsigned DQ_STORE_W = DQ_DATA_W + DQ_PGROUPS;

  // ---------------------------------------------------------------- checked command
  typedef enum logic [1:0] {
    CMD_REJECT  = 2'd0,  // not executed: descriptor check failed or descriptor unreadable
    CMD_DMA     = 2'd1,  // DMA task
    CMD_COMPUTE = 2'd2   // compute loop nest on resident operands
  } cmd_kind_e;

  // Band streaming of a compute command with ext_io (dataflow chapter, Band streaming):
  // addresses and sizes decoded by the descriptor check. Zero for other commands.
  typedef struct packed {
    logic              ext_io;         // input and output stream through the buffers
    logic [AXI_AW-1:0] ext_in;         // external address of input pixel (0, 0)
    logic [AXI_AW-1:0] ext_out;        // external address of output pixel (0, 0)
    logic [SPM_AW-1:0] in_buf0;        // input buffer 0 (in_buf * 256)
    logic [SPM_AW-1:0] in_buf1;        // input buffer 1 (in_buf0 + in_buf_size * 256)
    logic [SPM_AW-1:0] out_buf0;       // output buffer 0 (out_buf * 256)
    logic [SPM_AW-1:0] out_buf1;       // output buffer 1 (out_buf0 + out_buf_size * 256)
    logic [11:0]       band_rows;      // output rows per band, >= 1
    logic [15:0]       in_span;        // (band_rows - 1) * stride + dil * (kh - 1) + 1
    logic [15:0]       in_row_bytes;   // bytes of a loaded row: in_w * in_pix_pitch
    logic [15:0]       out_row_bytes;  // bytes of a stored row: out_w * out_pix_pitch
    logic [31:0]       band_pix;       // output pixels of a full band: band_rows * out_w
    logic [AXI_AW-1:0] in_step;        // band_rows * stride * in_row_pitch
    logic [AXI_AW-1:0] out_step;       // band_rows * out_row_pitch
    logic [AXI_AW-1:0] in_pad_off;     // pad_top * in_row_pitch
  } cp_stream_t;

  // One band handed from the band sequencer to the loop nest: the pixels
  // oy0 * out_w .. oy0 * out_w + npix - 1 in raster order, with the input and output bases
  // that the band's window fills and post-processor jobs carry. A resident command is one
  // band of every pixel with the descriptor's bases.
  typedef struct packed {
    logic [15:0]       oy0;       // first output row of the band
    logic [31:0]       npix;      // output pixels of the band, >= 1
    logic [SPM_AW-1:0] in_base;   // in_buf[b] - r0 * in_row_pitch (wraps at SPM_AW bits)
    logic [SPM_AW-1:0] out_base;  // out_buf[b] - oy0 * out_row_pitch (wraps)
    logic              last;      // last band of the command
  } cp_band_t;

  typedef struct packed {
    logic [1:0]  kind;       // cmd_kind_e
    logic [15:0] tag;        // descriptor tag (0 for an unreadable descriptor)
    logic        irq_en;
    logic        wait_prev;  // descriptor word 0 bit 9 (formats chapter, Command overlap)
    logic [3:0]  err_cls;    // CMD_REJECT: ERR_DESC, ERR_RD_BUS or ERR_RPOISON
    logic [31:0] err_info;   // CMD_REJECT with ERR_DESC: {16'b0, word[15:8], code[7:0]}
    logic [31:0] pix_total;  // output pixels out_h * out_w (compute)
    dma_task_t   dma;
    layer_t      layer;
    cp_stream_t  stream;     // CMD_COMPUTE with ext_io
  } cp_cmd_t;

  // ---------------------------------------------------------------- DESC err_info codes
  // err_info = {16'b0, descriptor word of the failing field [15:8], code [7:0]}. Checks
  // are made in the order of this list; the record names the first one that fails.
  typedef enum logic [7:0] {
    DCHK_NONE          = 8'h00,
    DCHK_OPCODE        = 8'h01,  // opcode not DMA, compute or pool (word 0)
    DCHK_RSVD          = 8'h02,  // reserved bits set (lowest such word)
    DCHK_EXT_IO        = 8'h03,  // ext_io set on a pool command (word 1)
    // FP8 combinations (compute; formats chapter, FP8 layers), before every check below:
    DCHK_FP8_DTYPE     = 8'h78,  // fp8 with dtype BF16 (word 0)
    DCHK_FP8_INT4      = 8'h79,  // fp8 with wt_int4 (word 0)
    DCHK_FP8_OUT_FMT   = 8'h7A,  // out_fp8 with out_fmt BF16 (word 0)
    DCHK_DMA_ROW_BYTES = 8'h10,  // row_bytes == 0 (word 5)
    DCHK_DMA_ROWS      = 8'h11,  // rows == 0 (word 5)
    DCHK_DMA_PLANES    = 8'h12,  // planes == 0 (word 6)
    DCHK_DMA_EXTENT    = 8'h13,  // scratchpad extent beyond the scratchpad (word 4)
    DCHK_MODE          = 8'h20,  // compute mode 3 (word 1)
    DCHK_KH            = 8'h21,  // kh == 0 (word 1)
    DCHK_KW            = 8'h22,  // kw == 0 (word 1)
    DCHK_STRIDE        = 8'h23,  // stride not 1 or 2 (word 1)
    DCHK_DIL           = 8'h24,  // dil not 1..8 (word 1)
    DCHK_IN_H          = 8'h25,  // in_h == 0 (word 3)
    DCHK_IN_W          = 8'h26,  // in_w == 0 (word 3)
    DCHK_IN_C          = 8'h27,  // in_c == 0 (word 4)
    DCHK_OUT_H         = 8'h28,  // out_h == 0 (word 7)
    DCHK_OUT_W         = 8'h29,  // out_w == 0 (word 7)
    DCHK_OUT_C         = 8'h2A,  // out_c == 0 (word 8)
    DCHK_MATMUL_SHAPE  = 8'h2B,  // matrix multiply with kernel, stride, dil or pad != 1/0
    DCHK_DW_CHANNELS   = 8'h2C,  // depthwise with out_c != in_c (word 8)
    DCHK_OUT_H_SIZE    = 8'h2D,  // out_h does not match the output size formula (word 7)
    DCHK_OUT_W_SIZE    = 8'h2E,  // out_w does not match the output size formula (word 7)
    DCHK_IN_PIX_PITCH  = 8'h2F,  // in_pix_pitch below Cp elements (word 4)
    DCHK_K_RANGE       = 8'h34,  // Cp or kh*kw*Cp/4 above 65535 (word 4)
    DCHK_POOL_MODE     = 8'h40,  // pool mode 3 (word 1)
    DCHK_POOL_DIL      = 8'h41,  // pool with dil != 1 (word 1)
    DCHK_POOL_CHANNELS = 8'h42,  // pool with out_c != in_c (word 8)
    DCHK_POOL_OUT_FMT  = 8'h43,  // pool with out_fmt != dtype (word 1)
    DCHK_POOL_RESIDUAL = 8'h44,  // pool with residual_en (word 1)
    DCHK_POOL_GSHAPE   = 8'h45,  // global average with kernel, stride or pad (word 1)
    DCHK_POOL_GOUT     = 8'h46,  // global average with out_h or out_w != 1 (word 7)
    // BF16 element alignment (compute and pool; formats chapter, Descriptors)
    DCHK_BF16_IN_BASE  = 8'h60,  // BF16 operands, resident, in_base odd (word 2)
    DCHK_BF16_IN_PIX   = 8'h61,  // BF16 operands, in_pix_pitch odd (word 4)
    DCHK_BF16_IN_ROW   = 8'h62,  // BF16 operands, in_row_pitch odd (word 5)
    DCHK_BF16_WT_BASE  = 8'h63,  // compute with BF16 operands, wt_base odd (word 10)
    DCHK_BF16_EXT_IN   = 8'h64,  // BF16 operands, ext_io, ext_in odd (word 2)
    DCHK_BF16_OUT_BASE = 8'h65,  // BF16 output, resident, out_base odd (word 6)
    DCHK_BF16_OUT_PIX  = 8'h66,  // BF16 output, out_pix_pitch odd (word 8)
    DCHK_BF16_OUT_ROW  = 8'h67,  // BF16 output, out_row_pitch odd (word 9)
    DCHK_BF16_RES_BASE = 8'h68,  // BF16 output, residual_en, res_base odd (word 14)
    DCHK_BF16_EXT_OUT  = 8'h69,  // BF16 output, ext_io, ext_out odd (word 6)
    // INT4 weights (compute with wt_int4), after the alignment checks:
    DCHK_INT4_GSEL     = 8'h70,  // wt_gsel above 3 (word 1)
    DCHK_SCALE_ALIGN   = 8'h71,  // scale_pitch not a multiple of 8 (word 14)
    DCHK_SCALE_PITCH   = 8'h72,  // scale_pitch below 8 * NG (word 14)
    DCHK_SCALE_RANGE   = 8'h73,  // scale table end above the scratchpad size (word 13)
    // Band streaming (ext_io), checked after every check above:
    DCHK_BAND_ROWS     = 8'h50,  // band_rows == 0 (word 12)
    DCHK_EXT_OUT_PITCH = 8'h51,  // out_pix_pitch != out_c elements (word 8)
    DCHK_EXT_IN_ROW    = 8'h52,  // in_w * in_pix_pitch above 65535 (word 4)
    DCHK_EXT_OUT_ROW   = 8'h53,  // out_w * out_pix_pitch above 65535 (word 8)
    DCHK_IN_BUF_RANGE  = 8'h54,  // in_buf_size 0, or both buffers not in the scratchpad (w 5)
    DCHK_OUT_BUF_RANGE = 8'h55,  // out_buf_size 0, or both buffers not in the scratchpad (w 9)
    DCHK_IN_BUF_SIZE   = 8'h56,  // band input rows * in_row_pitch above a buffer (word 10)
    DCHK_OUT_BUF_SIZE  = 8'h57,  // band rows * out_row_pitch above a buffer (word 11)
    DCHK_BUF_OVERLAP   = 8'h58,  // input and output buffer regions overlap (word 9)
    DCHK_BUF_WEIGHTS   = 8'h59,  // a buffer region overlaps the weight image (word 10)
    DCHK_BUF_PARAMS    = 8'h5A,  // a buffer region overlaps the parameter records (word 13)
    DCHK_BUF_RESIDUAL  = 8'h5B,  // a buffer region overlaps the residual tensor (word 14)
    DCHK_BUF_SCALES    = 8'h5C   // wt_int4: a buffer region overlaps the scale table (w 13)
  } desc_chk_e;

  // ---------------------------------------------------------------- error classes
  function automatic logic cls_is_data(input logic [3:0] c);
    return c == ERR_RD_BUS || c == ERR_RPOISON || c == ERR_SPM_UE || c == ERR_ACC_UE ||
           c == ERR_FIFO_DATA;
  endfunction

  function automatic logic cls_is_cmd(input logic [3:0] c);
    return c == ERR_DESC || c == ERR_FORMAT || c == ERR_WR_BUS || c == ERR_TIMEOUT ||
           c == ERR_FIFO_CTRL || c == ERR_SW_ABORT;
  endfunction

  function automatic logic cls_is_fatal(input logic [3:0] c);
    return c == ERR_DQ_PARITY || c == ERR_CTRL_PAR || c == ERR_HUNG;
  endfunction

  function automatic logic cls_policy(input logic [3:0] c, input logic [POL_W-1:0] p);
    logic r;
    case (c)
      ERR_RD_BUS:    r = p[POL_RD_BUS];
      ERR_RPOISON:   r = p[POL_RPOISON];
      ERR_SPM_UE:    r = p[POL_SPM_UE];
      ERR_ACC_UE:    r = p[POL_ACC_UE];
      ERR_FIFO_DATA: r = p[POL_FIFO_DATA];
      default:       r = 1'b0;
    endcase
    return r;
  endfunction

  // Command errors, and data errors whose policy bit is set, abort the command.
  function automatic logic cls_aborts(input logic [3:0] c, input logic [POL_W-1:0] p);
    return cls_is_cmd(c) || (cls_is_data(c) && cls_policy(c, p));
  endfunction

  // Classified events of one cycle for one command: any event, an abort, a data error,
  // and the class, detail and address of the first one.
  typedef struct packed {
    logic              any;
    logic              aborts;
    logic              data;
    logic [3:0]        cls;
    logic [31:0]       info;
    logic [AXI_AW-1:0] addr;
  } cp_ev_t;

  // Record state of one command in flight (execution sequencer: front and back command):
  // tag and interrupt enable, the first captured error, the abort and data-error flags,
  // and the record's counts.
  typedef struct packed {
    logic [15:0]       tag;
    logic              irq_en;
    logic              cap_valid;  // an error was captured
    logic [3:0]        cap_cls;
    logic [31:0]       cap_info;
    logic [AXI_AW-1:0] cap_addr;
    logic              abort_req;  // an abortable error was seen
    logic              data_err;   // a data error without its policy bit was seen
    logic [31:0]       cycles;
    logic [63:0]       nz_macs;
    logic [31:0]       poison;
  } cp_cst_t;

  // Precedence of one cycle's events: the top event's class, detail and address win.
  function automatic cp_ev_t ev_over(input cp_ev_t base, input cp_ev_t top);
    cp_ev_t r;
    r        = base;
    r.any    = base.any || top.any;
    r.aborts = base.aborts || top.aborts;
    r.data   = base.data || top.data;
    if (top.any) begin
      r.cls  = top.cls;
      r.info = top.info;
      r.addr = top.addr;
    end
    return r;
  endfunction

  // One event of a given class (a DMA result, an own event), classified by the policy.
  function automatic cp_ev_t ev_of(input logic v, input logic [3:0] c, input logic [31:0] info,
                                   input logic [AXI_AW-1:0] addr, input logic [POL_W-1:0] p);
    cp_ev_t r;
    r        = '0;
    r.any    = v;
    r.aborts = v && cls_aborts(c, p);
    r.data   = v && cls_is_data(c);
    r.cls    = v ? c : ERR_NONE;
    r.info   = v ? info : '0;
    r.addr   = v ? addr : '0;
    return r;
  endfunction

  // Scratchpad report field that names the requester port (SPM_P_*) of the read or
  // read-modify-write that found the word; the execution sequencer charges a report of
  // a post-processor port to the command whose post-processor jobs run.
  localparam int unsigned SPM_INFO_PORT_LSB = 16;
  localparam int unsigned SPM_INFO_PORT_W = 4;

endpackage
