// ri_cp_chk_pkg: tables of the descriptor check (ri_cp_check): the failing-check flags in
// check order (fail_e, index 0 reported first; ri_cp_check's fail_info gives each its
// descriptor word and err_info code), and the reserved-bit masks per descriptor word of
// DMA, compute and pool, and band-streaming compute commands, with the INT4 fields that
// a compute command (wt_int4) and a compute command with wt_int4 (wt_gsel, scale_base,
// scale_pitch) take out of them, and the FP8 fields of word 0 [15:10] that a compute
// command takes out of them (fp8_fields).
package ri_cp_chk_pkg;
  import ri_pkg::*;
  import ri_cp_pkg::*;

  // Failing-check flags in check order (index 0 is reported first).
  typedef enum int unsigned {
    F_OPCODE,
    F_RSVD,
    F_EXT_IO,
    F_FP8_DTYPE,  // FP8 combinations, right after the reserved-bit and ext_io checks
    F_FP8_INT4,
    F_FP8_OUT_FMT,
    F_ROW_BYTES,
    F_ROWS,
    F_PLANES,
    F_EXTENT,
    F_MODE,
    F_POOL_MODE,
    F_KH,
    F_KW,
    F_STRIDE,
    F_DIL,
    F_POOL_DIL,
    F_IN_H,
    F_IN_W,
    F_IN_C,
    F_OUT_H,
    F_OUT_W,
    F_OUT_C,
    F_MM_SHAPE,
    F_DW_CH,
    F_POOL_CH,
    F_POOL_FMT,
    F_POOL_RES,
    F_POOL_GSHAPE,
    F_POOL_GOUT,
    F_OH_SIZE,
    F_OW_SIZE,
    F_PIX_PITCH,
    F_K_RANGE,
    F_BF16_IN_BASE,  // BF16 element alignment, in the order of the specification
    F_BF16_IN_PIX,
    F_BF16_IN_ROW,
    F_BF16_WT_BASE,
    F_BF16_EXT_IN,
    F_BF16_OUT_BASE,
    F_BF16_OUT_PIX,
    F_BF16_OUT_ROW,
    F_BF16_RES_BASE,
    F_BF16_EXT_OUT,
    F_INT4_GSEL,  // INT4 weights, in the order of ri_cp_check_int4
    F_SCALE_ALIGN,
    F_SCALE_PITCH,
    F_SCALE_RANGE,
    F_BAND_ROWS,  // band-streaming checks, in the order of ri_cp_check_band
    F_EXT_OUT_PITCH,
    F_EXT_IN_ROW,
    F_EXT_OUT_ROW,
    F_IN_BUF_RANGE,
    F_OUT_BUF_RANGE,
    F_IN_BUF_SIZE,
    F_OUT_BUF_SIZE,
    F_BUF_OVERLAP,
    F_BUF_WEIGHTS,
    F_BUF_PARAMS,
    F_BUF_RESIDUAL,
    F_BUF_SCALES,
    F_NUM
  } fail_e;

  // Reserved bits per descriptor word: DMA, compute/pool, and compute with ext_io (the
  // band fields of words 2, 5, 6, 9..12 [31:20] and word 15 [31:16] are defined). The
  // INT4 fields are reserved in these masks and taken out below: wt_int4 (word 1 [2]) in
  // a compute command, wt_gsel (word 1 [5:3]), scale_base (word 13 [31:20]) and
  // scale_pitch (word 14 [31:20]) in a compute command with wt_int4.
  localparam logic [DESC_WORDS-1:0][31:0] RSVD_DMA = '{
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,  // 15..11
      32'hFFF0_0000,
      32'hFFF0_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'hFFFF_0000,  // 10..6
      32'h0000_0000,
      32'hFFF0_0000,
      32'hFFFF_FF00,
      32'h0000_0000,
      32'hFFFF_FFFE,  // 5..1
      32'h0000_FC00  // 0
  };
  localparam logic [DESC_WORDS-1:0][31:0] RSVD_CMP = '{
      32'hFFFF_0000,
      32'hFFF0_0000,
      32'hFFF0_0000,
      32'hFFF0_0000,
      32'hFFF0_0000,  // 15..11
      32'hFFF0_0000,
      32'hFFF0_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'hFFF0_0000,  // 10..6
      32'hFFF0_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'hFFF0_0000,
      32'h0000_00FC,  // 5..1
      32'h0000_FC00  // 0
  };
  localparam logic [DESC_WORDS-1:0][31:0] RSVD_EXT = '{
      32'h0000_0000,
      32'hFFF0_0000,
      32'hFFF0_0000,
      32'h0000_0000,
      32'h0000_0000,  // 15..11
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,  // 10..6
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_00FC,  // 5..1
      32'h0000_FC00  // 0
  };

  localparam logic [31:0] W1_INT4 = 32'h0000_0004;  // word 1 [2] wt_int4
  localparam logic [31:0] W1_GSEL = 32'h0000_0038;  // word 1 [5:3] wt_gsel
  localparam logic [31:0] W_HI12 = 32'hFFF0_0000;  // words 13, 14 [31:20]
  localparam int unsigned W_SCALE_BASE = 13;
  localparam int unsigned W_SCALE_PITCH = 14;

  // FP8 fields of a compute command (formats chapter, FP8 layers): word 0 bits
  // [W0_FP8_LSB +: 6] as fp8_w0_t. fp8 and out_fp8 are always fields; act_e5m2 and
  // wt_e5m2 only with fp8, out_e5m2 only with out_fp8, e5m2_inf only with out_fp8 and
  // out_e5m2. The result is the word 0 mask of the defined bits; the others stay
  // reserved (DCHK_RSVD, word 0).
  localparam int unsigned W0_FP8_LSB = 10;

  function automatic logic [31:0] fp8_fields(input logic fp8, input logic out_fp8,
                                             input logic out_e5m2);
    fp8_w0_t d;
    d          = '0;
    d.fp8      = 1'b1;
    d.out_fp8  = 1'b1;
    d.act_e5m2 = fp8;
    d.wt_e5m2  = fp8;
    d.out_e5m2 = out_fp8;
    d.e5m2_inf = out_fp8 && out_e5m2;
    return 32'(d) << W0_FP8_LSB;
  endfunction

endpackage
