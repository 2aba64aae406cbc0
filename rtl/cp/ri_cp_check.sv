// ri_cp_check: descriptor check and decode. Takes the queue head (left in place during
// the check), makes the descriptor checks of the specification, derives the layer
// parameters (Cp, block rows, tile columns, weight array bases, pixel count, INT4, FP8
// and K-slice fields) with shifts, small products and sequential multipliers (two here,
// one in ri_cp_check_int4), never a divide, and holds
// the checked command until the execution sequencer takes it; the head is popped when
// the result is written. A compute command with ext_io also runs the band-streaming
// checks and band decode of ri_cp_check_band. A failed check gives a CMD_REJECT command
// with ERR_DESC and err_info {word, code} of the first failing check (reserved bits, FP8
// combinations 0x78..0x7A, field and shape checks, BF16 element alignment 0x60..0x69,
// INT4 weights 0x70..0x73 (ri_cp_check_int4), then the band checks 0x50..0x5C; the FP8,
// alignment and INT4 checks settle within the multiplier phase, so they add no cycle);
// an unreadable descriptor gives CMD_REJECT with
// ERR_RD_BUS (or ERR_RPOISON), tag 0. A head failing its parity check is not decoded:
// o_dq_parity pulses once and the check stops (fatal).
// Latency: o_cmd_valid 22 cycles after the first cycle of a valid head (compute with
// ext_io: 40, the band checks end 18 cycles later); one command held at a time.
module ri_cp_check
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;
  import ri_cp_chk_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_halt,          // fatal: decode nothing more
    // queue head
    input  logic      i_head_valid,
    input  dq_entry_t i_head,
    input  logic      i_head_par_err,
    output logic      o_pop,
    output logic      o_dq_parity,     // one-cycle pulse: head failed its parity check
    // checked command
    output logic      o_cmd_valid,
    output cp_cmd_t   o_cmd,
    input  logic      i_cmd_take       // the sequencer takes o_cmd (with o_cmd_valid)
);

  localparam int unsigned MUL_A_W = SPM_AW;
  localparam int unsigned MUL_B_W = 16;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int unsigned SW = 20;  // signed width of the output size arithmetic
  localparam int unsigned WT_W = 24;  // weight array bases without wrapping
  localparam int unsigned BAND_N = 13;  // band-streaming checks
  localparam int unsigned INT4_N = 4;  // INT4-weight checks
  localparam int unsigned OV_W = 40;  // range bounds of the band check
  localparam int unsigned KS = kslice_cols(CFG);  // INT8 tile columns per K-slice

  typedef enum logic [2:0] {
    CK_IDLE,  // wait for a head and a free result register
    CK_DEC,   // register field checks and small products, start the multipliers
    CK_MUL,   // multipliers run; size checks and array bases settle (3 stages)
    CK_SUM,   // extent partial sums, pixel and tile-column counts
    CK_FIN,   // extent check
    CK_BAND,  // compute with ext_io: wait for the band-streaming checks
    CK_OUT,   // first failing check, write the result, pop the head
    CK_STOP   // parity error on the head: fatal, nothing more is decoded
  } ck_state_e;

  // The failing-check flags (fail_e) and the reserved-bit masks are in ri_cp_chk_pkg.

  // Descriptor word [15:8] and check code [7:0] reported for each flag.
  function automatic logic [15:0] fail_info(input int unsigned f, input logic [3:0] rw);
    logic [15:0] info;
    case (f)
      F_OPCODE:        info = {8'd0, DCHK_OPCODE};
      F_RSVD:          info = {8'(rw), DCHK_RSVD};
      F_EXT_IO:        info = {8'd1, DCHK_EXT_IO};
      F_FP8_DTYPE:     info = {8'd0, DCHK_FP8_DTYPE};
      F_FP8_INT4:      info = {8'd0, DCHK_FP8_INT4};
      F_FP8_OUT_FMT:   info = {8'd0, DCHK_FP8_OUT_FMT};
      F_ROW_BYTES:     info = {8'd5, DCHK_DMA_ROW_BYTES};
      F_ROWS:          info = {8'd5, DCHK_DMA_ROWS};
      F_PLANES:        info = {8'd6, DCHK_DMA_PLANES};
      F_EXTENT:        info = {8'd4, DCHK_DMA_EXTENT};
      F_MODE:          info = {8'd1, DCHK_MODE};
      F_POOL_MODE:     info = {8'd1, DCHK_POOL_MODE};
      F_KH:            info = {8'd1, DCHK_KH};
      F_KW:            info = {8'd1, DCHK_KW};
      F_STRIDE:        info = {8'd1, DCHK_STRIDE};
      F_DIL:           info = {8'd1, DCHK_DIL};
      F_POOL_DIL:      info = {8'd1, DCHK_POOL_DIL};
      F_IN_H:          info = {8'd3, DCHK_IN_H};
      F_IN_W:          info = {8'd3, DCHK_IN_W};
      F_IN_C:          info = {8'd4, DCHK_IN_C};
      F_OUT_H:         info = {8'd7, DCHK_OUT_H};
      F_OUT_W:         info = {8'd7, DCHK_OUT_W};
      F_OUT_C:         info = {8'd8, DCHK_OUT_C};
      F_MM_SHAPE:      info = {8'd1, DCHK_MATMUL_SHAPE};
      F_DW_CH:         info = {8'd8, DCHK_DW_CHANNELS};
      F_POOL_CH:       info = {8'd8, DCHK_POOL_CHANNELS};
      F_POOL_FMT:      info = {8'd1, DCHK_POOL_OUT_FMT};
      F_POOL_RES:      info = {8'd1, DCHK_POOL_RESIDUAL};
      F_POOL_GSHAPE:   info = {8'd1, DCHK_POOL_GSHAPE};
      F_POOL_GOUT:     info = {8'd7, DCHK_POOL_GOUT};
      F_OH_SIZE:       info = {8'd7, DCHK_OUT_H_SIZE};
      F_OW_SIZE:       info = {8'd7, DCHK_OUT_W_SIZE};
      F_PIX_PITCH:     info = {8'd4, DCHK_IN_PIX_PITCH};
      F_K_RANGE:       info = {8'd4, DCHK_K_RANGE};
      F_BF16_IN_BASE:  info = {8'd2, DCHK_BF16_IN_BASE};
      F_BF16_IN_PIX:   info = {8'd4, DCHK_BF16_IN_PIX};
      F_BF16_IN_ROW:   info = {8'd5, DCHK_BF16_IN_ROW};
      F_BF16_WT_BASE:  info = {8'd10, DCHK_BF16_WT_BASE};
      F_BF16_EXT_IN:   info = {8'd2, DCHK_BF16_EXT_IN};
      F_BF16_OUT_BASE: info = {8'd6, DCHK_BF16_OUT_BASE};
      F_BF16_OUT_PIX:  info = {8'd8, DCHK_BF16_OUT_PIX};
      F_BF16_OUT_ROW:  info = {8'd9, DCHK_BF16_OUT_ROW};
      F_BF16_RES_BASE: info = {8'd14, DCHK_BF16_RES_BASE};
      F_BF16_EXT_OUT:  info = {8'd6, DCHK_BF16_EXT_OUT};
      F_INT4_GSEL:     info = {8'd1, DCHK_INT4_GSEL};
      F_SCALE_ALIGN:   info = {8'd14, DCHK_SCALE_ALIGN};
      F_SCALE_PITCH:   info = {8'd14, DCHK_SCALE_PITCH};
      F_SCALE_RANGE:   info = {8'd13, DCHK_SCALE_RANGE};
      F_BAND_ROWS:     info = {8'd12, DCHK_BAND_ROWS};
      F_EXT_OUT_PITCH: info = {8'd8, DCHK_EXT_OUT_PITCH};
      F_EXT_IN_ROW:    info = {8'd4, DCHK_EXT_IN_ROW};
      F_EXT_OUT_ROW:   info = {8'd8, DCHK_EXT_OUT_ROW};
      F_IN_BUF_RANGE:  info = {8'd5, DCHK_IN_BUF_RANGE};
      F_OUT_BUF_RANGE: info = {8'd9, DCHK_OUT_BUF_RANGE};
      F_IN_BUF_SIZE:   info = {8'd10, DCHK_IN_BUF_SIZE};
      F_OUT_BUF_SIZE:  info = {8'd11, DCHK_OUT_BUF_SIZE};
      F_BUF_OVERLAP:   info = {8'd9, DCHK_BUF_OVERLAP};
      F_BUF_WEIGHTS:   info = {8'd10, DCHK_BUF_WEIGHTS};
      F_BUF_PARAMS:    info = {8'd13, DCHK_BUF_PARAMS};
      F_BUF_RESIDUAL:  info = {8'd14, DCHK_BUF_RESIDUAL};
      F_BUF_SCALES:    info = {8'd13, DCHK_BUF_SCALES};
      default:         info = {8'd0, DCHK_NONE};
    endcase
    return info;
  endfunction

  // Tile columns per K-slice: WIN_CH/4 (INT8 operands), WIN_CH/8 (BF16); with INT4
  // weights at most G/4 = 8 << gsel, so a K-slice never spans two weight groups (both are
  // powers of two, so the smaller divides the larger).
  function automatic logic [4:0] ks_cols_of(input logic dt, input logic i4, input logic [1:0] g);
    logic [6:0] base;
    logic [6:0] gcols;
    base  = (dt == DT_BF16) ? 7'(KS / 2) : 7'(KS);
    gcols = 7'd8 << g;
    return 5'((i4 && gcols < base) ? gcols : base);
  endfunction

  // ------------------------------------------------------------ state
  ck_state_e                          state_r;
  ck_state_e                          state_nxt;
  logic                               res_valid_r;
  logic                               res_valid_nxt;
  cp_cmd_t                            res_r;
  cp_cmd_t                            res_nxt;
  logic                               stream_en_r;  // o_cmd carries the band fields

  // decode stage registers
  logic        [     F_NUM-1:0]       fail_r;  // flags known at the decode stage
  logic        [     F_NUM-1:0]       fail_dec;
  logic        [           3:0]       rsvd_word_r;
  logic        [           3:0]       rsvd_word;
  logic                               is_dma_r;
  logic                               is_cmp_r;
  logic                               is_pool_r;
  logic                               is_gavg_r;  // pool mode 2: no output size formula
  logic                               is_ext_r;  // compute with ext_io: band checks run
  logic                               is_int4_r;  // compute with wt_int4: INT4 checks
  logic        [          16:0]       cp_r;  // in_c rounded up to a multiple of 4 (17 bits)
  logic        [          16:0]       cp_dec;
  logic        [          15:0]       br_total_r;
  logic signed [        SW-1:0]       sm_h_r;  // 2*pad - dil*(k-1) - 1, height
  logic signed [        SW-1:0]       sm_w_r;
  logic signed [        SW-1:0]       sm_h_dec;
  logic signed [        SW-1:0]       sm_w_dec;

  // multiplier-phase pipeline registers
  logic signed [        SW-1:0]       t_h_r;  // in_h + 2*pad_top - dil*(kh-1) - 1
  logic signed [        SW-1:0]       t_w_r;
  logic signed [        SW-1:0]       oh_lo;
  logic signed [        SW-1:0]       oh_hi;
  logic signed [        SW-1:0]       ow_lo;
  logic signed [        SW-1:0]       ow_hi;
  logic                               oh_bad_r;
  logic                               ow_bad_r;
  logic                               pitch_bad_r;
  logic        [      WT_W-1:0]       hdr_base_r;  // not wrapped; the layer takes 20 bits
  logic        [      WT_W-1:0]       col_base_r;
  logic        [      WT_W-1:0]       val_base_r;

  // sum stage registers
  logic        [     MUL_P_W:0]       ext_ab_r;  // (planes-1)*plane_stride + (rows-1)*row_stride
  logic        [      SPM_AW:0]       ext_cd_r;  // spm_addr + row_bytes
  logic                               krange_bad_r;
  logic                               extent_bad_r;

  // multipliers
  logic                               mul_start;
  logic        [   MUL_A_W-1:0]       mul_a_a;
  logic        [   MUL_B_W-1:0]       mul_a_b;
  logic        [   MUL_A_W-1:0]       mul_b_a;
  logic        [   MUL_B_W-1:0]       mul_b_b;
  logic                               mul_a_busy;
  logic                               mul_b_busy;
  logic        [   MUL_P_W-1:0]       mul_a_prod;
  logic        [   MUL_P_W-1:0]       mul_b_prod;

  // band-streaming checks
  logic                               band_start;
  logic                               band_done;
  logic        [    BAND_N-1:0]       band_fail;
  cp_stream_t                         band_stream;

  // INT4-weight checks
  logic        [    INT4_N-1:0]       int4_fail;
  logic        [      OV_W-1:0]       sc_lo;
  logic        [      OV_W-1:0]       sc_hi;

  /* verilator lint_off UNUSEDSIGNAL */  // reserved fields are checked on the raw words
  dma_desc_t                          dd;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // reserved fields are checked on the raw words
  cmp_desc_t                          cd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [DESC_WORDS-1:0][31:0] words;
  logic                               op_dma;
  logic                               op_cmp;
  logic                               op_pool;
  logic                               int4_dec;  // compute command with INT4 weights
  fp8_w0_t                            fp8_dec;  // FP8 fields of a compute command, else 0

  assign dd       = dma_desc_t'(i_head.desc);
  assign cd       = cmp_desc_t'(i_head.desc);
  assign words    = i_head.desc;
  assign op_dma   = (cd.w0.opcode == OP_DMA);
  assign op_cmp   = (cd.w0.opcode == OP_COMPUTE);
  assign op_pool  = (cd.w0.opcode == OP_POOL);
  assign int4_dec = op_cmp && cd.wt_int4;
  assign fp8_dec  = op_cmp ? fp8_w0_t'(cd.w0.rsvd) : '0;

  // ------------------------------------------------------------ FSM
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      CK_IDLE: begin
        if (i_head_valid && !i_halt) begin
          if (i_head_par_err) begin
            state_nxt = CK_STOP;
          end else if (!res_valid_r) begin
            state_nxt = CK_DEC;
          end
        end
      end
      CK_DEC:  state_nxt = CK_MUL;
      CK_MUL:  state_nxt = (mul_a_busy || mul_b_busy) ? CK_MUL : CK_SUM;
      CK_SUM:  state_nxt = CK_FIN;
      CK_FIN:  state_nxt = is_ext_r ? CK_BAND : CK_OUT;
      CK_BAND: state_nxt = band_done ? CK_OUT : CK_BAND;
      CK_OUT:  state_nxt = CK_IDLE;
      CK_STOP: state_nxt = CK_STOP;
      default: state_nxt = CK_IDLE;
    endcase
  end

  assign o_dq_parity = (state_r == CK_IDLE) && (state_nxt == CK_STOP);
  assign o_pop       = (state_r == CK_OUT);
  assign mul_start   = (state_r == CK_DEC);
  assign band_start  = (state_r == CK_DEC) && op_cmp && cd.ext_io;

  // ------------------------------------------------------------ decode-stage checks
  always_comb begin
    logic [DESC_WORDS-1:0]       rsvd_hit;
    logic [DESC_WORDS-1:0][31:0] rmask;
    rmask = op_dma ? RSVD_DMA : (op_cmp && cd.ext_io) ? RSVD_EXT : RSVD_CMP;
    if (op_cmp) begin
      rmask[0] = rmask[0] & ~fp8_fields(fp8_dec.fp8, fp8_dec.out_fp8, fp8_dec.out_e5m2);
      rmask[1] = rmask[1] & ~W1_INT4;
    end
    if (int4_dec) begin
      rmask[1]             = rmask[1] & ~W1_GSEL;
      rmask[W_SCALE_BASE]  = rmask[W_SCALE_BASE] & ~W_HI12;
      rmask[W_SCALE_PITCH] = rmask[W_SCALE_PITCH] & ~W_HI12;
    end
    for (int w = 0; w < DESC_WORDS; w++) begin
      rsvd_hit[w] = |(words[w] & rmask[w]);
    end
    rsvd_word = '0;
    for (int w = DESC_WORDS - 1; w >= 0; w--) begin
      if (rsvd_hit[w]) begin
        rsvd_word = 4'(w);
      end
    end

    fail_dec                = '0;
    fail_dec[F_OPCODE]      = !(op_dma || op_cmp || op_pool);
    fail_dec[F_RSVD]        = |rsvd_hit;
    fail_dec[F_EXT_IO]      = op_pool && cd.ext_io;

    // FP8 combinations: an operand is BF16 or FP8, INT4 weights take INT8 or BF16
    // activations, the output is BF16 or FP8. With these passing, an FP8 input has
    // dtype = DT_INT8 and an FP8 output out_fmt = 0, so every later check takes the
    // one-byte element of INT8 (pitch minimum, band pitch) and no BF16 alignment check.
    fail_dec[F_FP8_DTYPE]   = fp8_dec.fp8 && (cd.dtype == DT_BF16);
    fail_dec[F_FP8_INT4]    = fp8_dec.fp8 && cd.wt_int4;
    fail_dec[F_FP8_OUT_FMT] = fp8_dec.out_fp8 && (cd.out_fmt == DT_BF16);
    if (op_dma) begin
      fail_dec[F_ROW_BYTES] = (dd.row_bytes == '0);
      fail_dec[F_ROWS]      = (dd.rows == '0);
      fail_dec[F_PLANES]    = (dd.planes == '0);
    end
    // Shape checks common to compute and pool commands.
    if (op_cmp || op_pool) begin
      fail_dec[F_KH]     = (cd.kh == '0);
      fail_dec[F_KW]     = (cd.kw == '0);
      fail_dec[F_STRIDE] = (cd.stride != 2'd1) && (cd.stride != 2'd2);
      fail_dec[F_IN_H]   = (cd.in_h == '0);
      fail_dec[F_IN_W]   = (cd.in_w == '0);
      fail_dec[F_IN_C]   = (cd.in_c == '0);
      fail_dec[F_OUT_H]  = (cd.out_h == '0);
      fail_dec[F_OUT_W]  = (cd.out_w == '0);
      fail_dec[F_OUT_C]  = (cd.out_c == '0);
    end
    // Every combination of dtype, out_fmt, act and residual_en is a valid compute command
    // (the FP8 combinations above aside).
    if (op_cmp) begin
      fail_dec[F_MODE] = (cd.mode == MODE_RSVD);
      fail_dec[F_DIL] = (cd.dil == '0) || (cd.dil > 4'd8);
      fail_dec[F_MM_SHAPE] = (cd.mode == MODE_MATMUL) &&
                             (cd.kh != 3'd1 || cd.kw != 3'd1 || cd.stride != 2'd1 ||
                              cd.dil != 4'd1 || cd.pad_top != '0 || cd.pad_left != '0);
      fail_dec[F_DW_CH] = (cd.mode == MODE_DEPTHWISE) && (cd.out_c != cd.in_c);
    end
    // Pool: max, average or global average; one output channel per input channel, the
    // output in the operand format, no residual, no dilation. Global average takes the
    // whole plane: a 1 x 1 output from a 1 x 1 kernel description without padding.
    if (op_pool) begin
      fail_dec[F_POOL_MODE] = (cd.mode == MODE_RSVD);
      fail_dec[F_POOL_DIL] = (cd.dil != 4'd1);
      fail_dec[F_POOL_CH] = (cd.out_c != cd.in_c);
      fail_dec[F_POOL_FMT] = (cd.out_fmt != cd.dtype);
      fail_dec[F_POOL_RES] = cd.residual_en;
      fail_dec[F_POOL_GSHAPE] = (cd.mode == POOL_GAVG) &&
                                (cd.kh != 3'd1 || cd.kw != 3'd1 || cd.stride != 2'd1 ||
                                 cd.pad_top != '0 || cd.pad_left != '0);
      fail_dec[F_POOL_GOUT] = (cd.mode == POOL_GAVG) && (cd.out_h != 16'd1 || cd.out_w != 16'd1);
    end
    // BF16 element alignment: every base and pitch of a BF16 tensor is even. The external
    // addresses of ext_io share bit 0 with in_base and out_base (ext_in[19:0] is word 2,
    // ext_out[19:0] word 6), so the ext_io flag selects which code an odd bit 0 gives. A
    // pool command with ext_io has already failed F_EXT_IO, which is reported first.
    if (op_cmp || op_pool) begin
      if (cd.dtype == DT_BF16) begin
        fail_dec[F_BF16_IN_BASE] = !cd.ext_io && cd.in_base[0];
        fail_dec[F_BF16_IN_PIX]  = cd.in_pix_pitch[0];
        fail_dec[F_BF16_IN_ROW]  = cd.in_row_pitch[0];
        fail_dec[F_BF16_WT_BASE] = op_cmp && cd.wt_base[0];
        fail_dec[F_BF16_EXT_IN]  = cd.ext_io && cd.in_base[0];
      end
      if (cd.out_fmt == DT_BF16) begin
        fail_dec[F_BF16_OUT_BASE] = !cd.ext_io && cd.out_base[0];
        fail_dec[F_BF16_OUT_PIX]  = cd.out_pix_pitch[0];
        fail_dec[F_BF16_OUT_ROW]  = cd.out_row_pitch[0];
        fail_dec[F_BF16_RES_BASE] = cd.residual_en && cd.res_base[0];
        fail_dec[F_BF16_EXT_OUT]  = cd.ext_io && cd.out_base[0];
      end
    end
  end

  // Small products: dil (<= 15) times kernel extent (<= 6).
  always_comb begin
    logic [6:0] dk_h;
    logic [6:0] dk_w;
    dk_h     = 7'(cd.dil) * 7'(cd.kh - 3'd1);
    dk_w     = 7'(cd.dil) * 7'(cd.kw - 3'd1);
    sm_h_dec = SW'(signed'({1'b0, cd.pad_top, 1'b0})) - SW'(signed'({1'b0, dk_h})) - SW'(1);
    sm_w_dec = SW'(signed'({1'b0, cd.pad_left, 1'b0})) - SW'(signed'({1'b0, dk_w})) - SW'(1);
    cp_dec   = (17'(cd.in_c) + 17'd3) & ~17'd3;
  end

  // Multiplier operands. DMA: the two stride products of the scratchpad extent.
  // Compute: out_h * out_w and (kh * kw) * (Cp / 4).
  always_comb begin
    if (op_dma) begin
      mul_a_a = dd.spm_plane_stride;
      mul_a_b = dd.planes - 16'd1;
      mul_b_a = dd.spm_row_stride;
      mul_b_b = dd.rows - 16'd1;
    end else begin
      mul_a_a = MUL_A_W'(cd.out_w);
      mul_a_b = cd.out_h;
      mul_b_a = MUL_A_W'(cp_dec[16:2]);
      mul_b_b = MUL_B_W'(6'(cd.kh) * 6'(cd.kw));
    end
  end

  ri_cp_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul_a (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(mul_start),
      .i_a    (mul_a_a),
      .i_b    (mul_a_b),
      .o_busy (mul_a_busy),
      .o_prod (mul_a_prod)
  );

  ri_cp_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul_b (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(mul_start),
      .i_a    (mul_b_a),
      .i_b    (mul_b_b),
      .o_busy (mul_b_busy),
      .o_prod (mul_b_prod)
  );

  always_ff @(posedge i_clk) begin
    if (state_r == CK_DEC) begin
      fail_r      <= fail_dec;
      rsvd_word_r <= rsvd_word;
      is_dma_r    <= op_dma;
      is_cmp_r    <= op_cmp;
      is_pool_r   <= op_pool;
      is_gavg_r   <= op_pool && (cd.mode == POOL_GAVG);
      is_ext_r    <= op_cmp && cd.ext_io;
      is_int4_r   <= int4_dec;
      cp_r        <= cp_dec;
      br_total_r  <= 16'((17'(cd.out_c) + 17'd3) >> 2);
      sm_h_r      <= sm_h_dec;
      sm_w_r      <= sm_w_dec;
    end
  end

  // ------------------------------------------------------------ multiplier phase
  // Output size bounds (out-1)*stride and out*stride, signed like T.
  always_comb begin
    logic s2;
    s2    = (cd.stride == 2'd2);
    oh_lo = signed'(SW'(cd.out_h) - SW'(1)) <<< s2;
    oh_hi = signed'(SW'(cd.out_h)) <<< s2;
    ow_lo = signed'(SW'(cd.out_w) - SW'(1)) <<< s2;
    ow_hi = signed'(SW'(cd.out_w)) <<< s2;
  end

  // Three register stages recomputed every CK_MUL cycle from the stable decode registers
  // and head fields; CK_MUL lasts 16 cycles, so all three have settled when it ends.
  always_ff @(posedge i_clk) begin
    if (state_r == CK_MUL) begin
      // stage 1
      t_h_r       <= SW'(cd.in_h) + sm_h_r;
      t_w_r       <= SW'(cd.in_w) + sm_w_r;
      hdr_base_r  <= WT_W'(cd.wt_base) + (WT_W'(br_total_r + 16'd1) << 3);
      pitch_bad_r <= (18'(cd.in_pix_pitch) < (18'(cp_r) << cd.dtype));
      // stage 2: (out-1)*stride <= T < out*stride, stride 1 or 2
      oh_bad_r    <= !(oh_lo <= t_h_r && t_h_r < oh_hi);
      ow_bad_r    <= !(ow_lo <= t_w_r && t_w_r < ow_hi);
      col_base_r  <= hdr_base_r + (WT_W'(cd.wt_tiles) << 2);
      // stage 3: value array after the column indices, rounded up to 4 bytes
      val_base_r  <= (col_base_r + (WT_W'(cd.wt_tiles) << 1) + WT_W'(3)) & ~WT_W'(3);
    end
  end

  // ------------------------------------------------------------ band streaming
  // Runs beside the multiplier phase; val_base_r has settled before the band unit reads it.
  ri_cp_check_band #(
      .CFG (CFG),
      .WT_W(WT_W),
      .OV_W(OV_W)
  ) u_band (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (band_start),
      .i_desc       (cd),
      .i_wt_val_base(val_base_r),
      .i_sc_lo      (sc_lo),
      .i_sc_hi      (sc_hi),
      .o_done       (band_done),
      .o_fail       (band_fail),
      .o_stream     (band_stream)
  );

  // ------------------------------------------------------------ INT4 weights
  // Its multiplier starts with the two above and ends four steps earlier; NG and the
  // table end settle in CK_SUM and CK_FIN, before the band check's last stage reads them.
  ri_cp_check_int4 #(
      .CFG (CFG),
      .OV_W(OV_W)
  ) u_int4 (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (state_r == CK_DEC),
      .i_sum     (state_r == CK_SUM),
      .i_fin     (state_r == CK_FIN),
      .i_desc    (cd),
      .i_kc_total(mul_b_prod[15:0]),
      .o_fail    (int4_fail),
      .o_sc_lo   (sc_lo),
      .o_sc_hi   (sc_hi)
  );

  // ------------------------------------------------------------ sum and extent stages
  always_ff @(posedge i_clk) begin
    if (state_r == CK_SUM) begin
      ext_ab_r     <= (MUL_P_W + 1)'(mul_a_prod) + (MUL_P_W + 1)'(mul_b_prod);
      ext_cd_r     <= (SPM_AW + 1)'(dd.spm_addr) + (SPM_AW + 1)'(dd.row_bytes);
      krange_bad_r <= cp_r[16] || (mul_b_prod > MUL_P_W'(16'hFFFF));
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == CK_FIN) begin
      extent_bad_r <= ((MUL_P_W + 2)'(ext_ab_r) + (MUL_P_W + 2)'(ext_cd_r)) >
                      (MUL_P_W + 2)'(CFG.SPM_BYTES);
    end
  end

  // ------------------------------------------------------------ result
  always_comb begin
    logic [F_NUM-1:0] fail;
    logic [     15:0] info;
    logic             any_fail;
    fail = fail_r;
    if (is_dma_r) begin
      fail[F_EXTENT] = extent_bad_r;
    end else if (is_cmp_r) begin
      fail[F_OH_SIZE]   = oh_bad_r;
      fail[F_OW_SIZE]   = ow_bad_r;
      fail[F_PIX_PITCH] = pitch_bad_r;
      fail[F_K_RANGE]   = krange_bad_r;
      if (is_int4_r) begin
        fail[F_INT4_GSEL+:INT4_N] = int4_fail;
      end
      if (is_ext_r) begin
        fail[F_BAND_ROWS+:BAND_N] = band_fail;
      end
    end else if (is_pool_r) begin
      fail[F_OH_SIZE] = oh_bad_r && !is_gavg_r;
      fail[F_OW_SIZE] = ow_bad_r && !is_gavg_r;
      fail[F_K_RANGE] = cp_r[16];
    end
    any_fail = |fail;
    info     = '0;
    for (int f = F_NUM - 1; f >= 0; f--) begin
      if (fail[f]) begin
        info = fail_info(f, rsvd_word_r);
      end
    end

    res_nxt           = '0;
    res_nxt.tag       = cd.w0.tag;
    res_nxt.irq_en    = cd.w0.irq_en;
    res_nxt.wait_prev = cd.w0.wait_prev;
    res_nxt.kind      = is_dma_r ? CMD_DMA : CMD_COMPUTE;  // pool runs as a compute command
    res_nxt.err_cls   = ERR_NONE;
    res_nxt.err_info  = '0;
    if (i_head.flags.bus_err || i_head.flags.poison) begin
      res_nxt.kind    = CMD_REJECT;
      res_nxt.tag     = '0;
      res_nxt.irq_en  = 1'b0;
      res_nxt.err_cls = i_head.flags.bus_err ? ERR_RD_BUS : ERR_RPOISON;
    end else if (any_fail) begin
      res_nxt.kind     = CMD_REJECT;
      res_nxt.err_cls  = ERR_DESC;
      res_nxt.err_info = {16'd0, info};
    end
    res_nxt.pix_total            = mul_a_prod[31:0];

    res_nxt.dma.dir              = dd.dir;
    res_nxt.dma.ext_addr         = {dd.ext_addr_hi, dd.ext_addr_lo};
    res_nxt.dma.spm_addr         = dd.spm_addr;
    res_nxt.dma.row_bytes        = dd.row_bytes;
    res_nxt.dma.rows             = dd.rows;
    res_nxt.dma.planes           = dd.planes;
    res_nxt.dma.ext_row_stride   = dd.ext_row_stride;
    res_nxt.dma.ext_plane_stride = dd.ext_plane_stride;
    res_nxt.dma.spm_row_stride   = dd.spm_row_stride;
    res_nxt.dma.spm_plane_stride = dd.spm_plane_stride;

    res_nxt.layer.mode           = cd.mode;
    res_nxt.layer.is_pool        = is_pool_r;
    res_nxt.layer.dtype          = cd.dtype;
    res_nxt.layer.out_fmt        = cd.out_fmt;
    res_nxt.layer.act            = cd.act;
    res_nxt.layer.residual_en    = cd.residual_en;
    res_nxt.layer.kh             = cd.kh;
    res_nxt.layer.kw             = cd.kw;
    res_nxt.layer.stride         = cd.stride;
    res_nxt.layer.dil            = cd.dil;
    res_nxt.layer.pad_top        = cd.pad_top;
    res_nxt.layer.pad_left       = cd.pad_left;
    res_nxt.layer.pad_value      = cd.pad_value;
    res_nxt.layer.in_base        = cd.in_base;
    res_nxt.layer.in_h           = cd.in_h;
    res_nxt.layer.in_w           = cd.in_w;
    res_nxt.layer.in_c           = cd.in_c;
    res_nxt.layer.cp             = cp_r[15:0];
    res_nxt.layer.in_pix_pitch   = cd.in_pix_pitch;
    res_nxt.layer.in_row_pitch   = cd.in_row_pitch;
    res_nxt.layer.out_base       = cd.out_base;
    res_nxt.layer.out_h          = cd.out_h;
    res_nxt.layer.out_w          = cd.out_w;
    res_nxt.layer.out_c          = cd.out_c;
    res_nxt.layer.out_pix_pitch  = cd.out_pix_pitch;
    res_nxt.layer.out_row_pitch  = cd.out_row_pitch;
    res_nxt.layer.wt_ptr_base    = cd.wt_base;
    res_nxt.layer.wt_hdr_base    = hdr_base_r[SPM_AW-1:0];
    res_nxt.layer.wt_col_base    = col_base_r[SPM_AW-1:0];
    res_nxt.layer.wt_val_base    = val_base_r[SPM_AW-1:0];
    res_nxt.layer.wt_tiles       = cd.wt_tiles;
    res_nxt.layer.wt_val_bytes   = cd.wt_val_bytes;
    res_nxt.layer.br_total       = br_total_r;
    res_nxt.layer.kc_total       = mul_b_prod[15:0];
    res_nxt.layer.param_base     = cd.param_base;
    res_nxt.layer.res_base       = cd.res_base;
    // INT4 weights: zero unless a compute command with wt_int4. K-slice width for every
    // layer; binary32 accumulators with BF16 or FP8 operands or INT4 weights.
    res_nxt.layer.wt_int4        = is_int4_r;
    res_nxt.layer.gsel           = is_int4_r ? cd.wt_gsel[1:0] : 2'd0;
    res_nxt.layer.scale_base     = is_int4_r ? (SPM_AW'(cd.scale_base) << 8) : '0;
    res_nxt.layer.scale_pitch    = is_int4_r ? cd.scale_pitch : '0;
    res_nxt.layer.ks_cols        = ks_cols_of(cd.dtype, is_int4_r, cd.wt_gsel[1:0]);
    res_nxt.layer.fp_acc         = (cd.dtype == DT_BF16) || is_int4_r || fp8_dec.fp8;
    // FP8: zero unless a compute command sets them; an accepted command has dtype =
    // DT_INT8 with fp8, so ks_cols above is the INT8 K-slice. Format bits are zero unless
    // their enabling fields are set (reserved-bit check).
    res_nxt.layer.fp8            = fp8_dec.fp8;
    res_nxt.layer.act_e5m2       = fp8_dec.fp8 && fp8_dec.act_e5m2;
    res_nxt.layer.wt_e5m2        = fp8_dec.fp8 && fp8_dec.wt_e5m2;
    res_nxt.layer.out_fp8        = fp8_dec.out_fp8;
    res_nxt.layer.out_e5m2       = fp8_dec.out_fp8 && fp8_dec.out_e5m2;
    res_nxt.layer.e5m2_inf       = fp8_dec.out_fp8 && fp8_dec.out_e5m2 && fp8_dec.e5m2_inf;
  end

  always_comb begin
    res_valid_nxt = res_valid_r;
    if (o_cmd_valid && i_cmd_take) begin
      res_valid_nxt = 1'b0;
    end
    if (state_r == CK_OUT) begin
      res_valid_nxt = 1'b1;
    end
  end

  // ------------------------------------------------------------ registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= CK_IDLE;
      res_valid_r <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      res_valid_r <= res_valid_nxt;
    end
  end

  // The band fields stay in the band unit, which is not restarted before the command is
  // taken (CK_DEC follows only a free result register); res_r.stream is zero.
  always_ff @(posedge i_clk) begin
    if (state_r == CK_OUT) begin
      res_r       <= res_nxt;
      stream_en_r <= (res_nxt.kind == CMD_COMPUTE) && is_ext_r;
    end
  end

  always_comb begin
    o_cmd        = res_r;
    o_cmd.stream = stream_en_r ? band_stream : '0;
  end

  assign o_cmd_valid = res_valid_r;

  // ------------------------------------------------------------ elaboration checks
  if (CFG.SPM_BYTES > (1 << SPM_AW) || MUL_P_W + 2 > 64) begin : g_bad_cfg
    $error("ri_cp_check: scratchpad larger than the descriptor address field");
  end
  if (KS < 2 || KS > 16 || (KS & (KS - 1)) != 0) begin : g_bad_ks
    $error("ri_cp_check: INT4 K-slices need a power-of-two slice width of 2..16 columns");
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != CK_IDLE && state_r != CK_STOP) |-> i_head_valid);
  a_out_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CK_OUT |-> !res_valid_r);
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid && !i_cmd_take |=> o_cmd_valid && $stable(
      o_cmd
  ));
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_take |-> o_cmd_valid);
  a_band_only_ext :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CK_BAND |-> is_ext_r);
  a_band_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == CK_OUT && is_ext_r |-> band_done);
`endif

endmodule
