// FP8 part of the model-only testbench (included in ri_tb_model): the FP8 descriptor rules
// of the formats chapter (FP8 layers: the six fields, their reserved-bit rules, the checks
// 0x78..0x7A and their place in the check order, the bits in DMA and pool commands),
// hand-computed FP8 quad sums (the order (p0 + p1) + (p2 + p3) decides the result) and
// FP8 output-path cases (conversion, ReLU, clipped ReLU, PWL and NaN), and random FP8
// layers of every operand-format pair and output format (INT8, BF16, E4M3, E5M2
// saturating and infinity), plus FP8 outputs of INT8, BF16 and INT4-weight layers, each
// run through the ring with its record checked; FP8-operand layers are dumped for the
// ml-dtypes cross-check (dv/py/xcheck_fp8_layers.py).

  // A valid FP8 3x3 convolution descriptor (4x4x8 in, 4x4x8 out, padding 1).
  function automatic ri_layer fp8_desc_layer();
    ri_layer l = new();
    l.mode = MODE_CONV;
    l.kh = 3;
    l.kw = 3;
    l.pad_top = 1;
    l.pad_left = 1;
    l.in_h = 4;
    l.in_w = 4;
    l.in_c = 8;
    l.out_h = 4;
    l.out_w = 4;
    l.out_c = 8;
    l.in_pix_pitch = 8;
    l.in_row_pitch = 32;
    l.out_pix_pitch = 8;
    l.out_row_pitch = 32;
    l.in_base = 'h100;
    l.wt_base = 'h200;
    l.param_base = 'h400;
    l.out_base = 'h800;
    l.fp8 = 1;
    return l;
  endfunction

  // Expected result of word 0 [15:10] = v on a compute command: 0 valid, else DCHK_RSVD
  // (a format bit without its enabling field).
  function automatic int fp8_bits_code(bit [5:0] v);
    if ((v[1] || v[2]) && !v[0]) return 'h02;
    if (v[4] && !v[3]) return 'h02;
    if (v[5] && !(v[3] && v[4])) return 'h02;
    return 0;
  endfunction

  int fp8_ncase;
  function automatic void fp8_expect(ri_layer l, bit [DESC_BITS-1:0] d, int code, int word,
                                     string what, ref int nbad);
    bit ok = l.check(d, CFG.SPM_BYTES);
    fp8_ncase++;
    if (ok != (code == 0) || l.dchk_code != code || (code != 0 && l.dchk_word != word)) begin
      ri_log::error($sformatf("FP8 descriptor %s: valid %0d code %02h word %0d, %s", what, ok,
                              l.dchk_code, l.dchk_word,
                              $sformatf("expected %02h word %0d", code, word)));
      nbad++;
    end
  endfunction

  function automatic void check_fp8_desc();
    int nbad = 0;
    int n = 0;
    ri_layer b = fp8_desc_layer();
    ri_layer l;
    bit [DESC_BITS-1:0] d;
    fp8_ncase = 0;
    // every value of the six bits on a compute command with INT8 dtype and out_fmt
    for (int v = 0; v < 64; v++) begin
      l = new();
      l.from_bits(b.to_bits());
      d = l.to_bits();
      d[15:10] = 6'(v);
      l.from_bits(d);
      fp8_expect(l, d, fp8_bits_code(6'(v)), 0, $sformatf("bits %02h", v), nbad);
    end
    // the combination checks, alone and against each other and later checks
    l = new();
    l.from_bits(b.to_bits());
    l.dtype = DT_BF16;
    l.in_pix_pitch = 16;
    l.in_row_pitch = 64;
    fp8_expect(l, l.to_bits(), 'h78, 0, "fp8 with dtype 1", nbad);
    l.out_fp8 = 1;
    l.out_fmt = 1;
    fp8_expect(l, l.to_bits(), 'h78, 0, "0x78 before 0x7A", nbad);
    l.kh = 0;
    fp8_expect(l, l.to_bits(), 'h78, 0, "0x78 before the kernel check", nbad);
    l.e5m2_inf = 1;  // without out_e5m2: reserved, before 0x78
    fp8_expect(l, l.to_bits(), 'h02, 0, "reserved bit before 0x78", nbad);
    l = new();
    l.from_bits(b.to_bits());
    l.wt_int4 = 1;
    l.scale_pitch = 64;
    fp8_expect(l, l.to_bits(), 'h79, 0, "fp8 with wt_int4", nbad);
    l.out_fp8 = 1;
    l.out_fmt = 1;
    fp8_expect(l, l.to_bits(), 'h79, 0, "0x79 before 0x7A", nbad);
    l.dtype = DT_BF16;
    fp8_expect(l, l.to_bits(), 'h78, 0, "0x78 before 0x79", nbad);
    l = new();
    l.from_bits(b.to_bits());
    l.fp8 = 0;
    l.out_fp8 = 1;
    l.out_fmt = 1;
    fp8_expect(l, l.to_bits(), 'h7A, 0, "out_fp8 with out_fmt 1", nbad);
    l.dtype = DT_BF16;
    l.in_pix_pitch = 16;
    l.in_row_pitch = 64;
    l.in_base = 1;
    fp8_expect(l, l.to_bits(), 'h7A, 0, "0x7A before the BF16 alignment", nbad);
    // no BF16 alignment on FP8 tensors: odd bases and pitches are accepted
    l = new();
    l.from_bits(b.to_bits());
    l.out_fp8 = 1;
    l.out_e5m2 = 1;
    l.e5m2_inf = 1;
    l.residual_en = 1;
    l.res_base = 'hA01;
    l.in_base = 'h101;
    l.out_base = 'h801;
    l.in_row_pitch = 33;
    l.out_pix_pitch = 9;
    l.out_row_pitch = 37;
    l.wt_base = 'h202;
    fp8_expect(l, l.to_bits(), 0, 0, "odd FP8 bases and pitches", nbad);
    // in_pix_pitch minimum Cp bytes
    l.in_pix_pitch = 7;
    fp8_expect(l, l.to_bits(), 'h2F, 4, "FP8 in_pix_pitch below Cp", nbad);
    // every valid compute combination of INT8 / BF16 operands and INT4 weights with an
    // FP8 output
    for (int k = 0; k < 3; k++) begin
      l = new();
      l.from_bits(b.to_bits());
      l.fp8 = 0;
      l.out_fp8 = 1;
      l.out_e5m2 = k[0];
      if (k == 1) begin
        l.dtype = DT_BF16;
        l.in_pix_pitch = 16;
        l.in_row_pitch = 64;
      end
      if (k == 2) begin
        l.wt_int4 = 1;
        l.scale_pitch = 64;
      end
      fp8_expect(l, l.to_bits(), 0, 0, $sformatf("FP8 output of operand kind %0d", k), nbad);
    end
    // DMA and pool commands: each of the six bits is reserved
    for (int i = 0; i < 6; i++) begin
      ri_dma_op op = new();
      ri_gen_layer gp = new();
      op.row_bytes = 64;
      d = op.to_bits();
      d[10 + i] = 1'b1;
      if (op.check(d, CFG.SPM_BYTES) || op.chk_code != 'h02 || op.chk_word != 0) begin
        ri_log::error($sformatf("FP8 bit %0d in a DMA command: code %02h word %0d", 10 + i,
                                op.chk_code, op.chk_word));
        nbad++;
      end
      l = gp.make_pool(POOL_MAX, 2, 2, 0, DT_INT8, 8);
      d = l.to_bits();
      d[10 + i] = 1'b1;
      l.from_bits(d);
      fp8_expect(l, d, 'h02, 0, $sformatf("bit %0d in a pool command", 10 + i), nbad);
      // the reserved bit comes before the ext_io check of a pool command
      l.ext_io = 1;
      d = l.to_bits();
      fp8_expect(l, d, 'h02, 0, $sformatf("bit %0d in a pool command with ext_io", 10 + i),
                 nbad);
      n++;
    end
    ri_log::info($sformatf("FP8 descriptor rules: %0d cases, %0d wrong", fp8_ncase + n, nbad));
  endfunction

  // Hand-computed FP8 accumulation: a 1x1 matrix multiply of one pixel, 4 channels in,
  // one block row, E5M2 operands. Row 0: w = (1, 2^13, -2^13, 1), x = (1, 2^12, 2^12, 1):
  // products 1, 2^25, -2^25, 1; (1 + 2^25) rounds to 2^25, (-2^25 + 1) ties to -2^25, so
  // the quad sum is +0 (a left-to-right sum would give 1.0). Row 1: positions 0 and 3 only,
  // (1) + (1) = 2. Row 2: position 1 only, 2^25. Row 3: w = (2^-16, -2^-16, 0, 0) stored,
  // x = (1, 1, ..): +2^-16 + -2^-16 = +0, then +0 + +0 (stored zeros) = +0; the output is
  // f2f8 of acc * 1.0 in E5M2 saturating: 0x00, 0x40 (2.0), 0x7B (2^25 saturates),
  // 0x00.
  function automatic void check_fp8_hand(ri_ref_model m, int i);
    ri_layer      l = new();
    ri_wmat       w = new(4, 4);
    byte unsigned img[];
    byte unsigned par[];
    int           tn;
    int           vb;
    byte          wv[4][4] = '{'{8'h3C, 8'h70, 8'hF0, 8'h3C}, '{8'h3C, 8'h00, 8'h00, 8'h3C},
                               '{8'h00, 8'h70, 8'h00, 8'h00}, '{8'h01, 8'h00, 8'h00, 8'h81}};
    bit [7:0]     xv[4] = '{8'h3C, 8'h6C, 8'h6C, 8'h3C};
    bit [31:0]    exp_acc[4] = '{32'h0000_0000, 32'h4000_0000, 32'h4C00_0000, 32'h0000_0000};
    bit [7:0]     exp_y[4] = '{8'h00, 8'h40, 8'h7B, 8'h00};
    l.mode = MODE_MATMUL;
    l.in_h = 1;
    l.in_w = 1;
    l.in_c = 4;
    l.out_h = 1;
    l.out_w = 1;
    l.out_c = 4;
    l.in_pix_pitch = 4;
    l.in_row_pitch = 4;
    l.out_pix_pitch = 4;
    l.out_row_pitch = 4;
    l.fp8 = 1;
    l.act_e5m2 = 1;
    l.wt_e5m2 = 1;
    l.out_fp8 = 1;
    l.out_e5m2 = 1;
    for (int r = 0; r < 4; r++) for (int c = 0; c < 4; c++) w.set(r, c, wv[r][c]);
    // row 3 stores its zeros too: a dense image
    ri_bbcsr::encode(w, 1, img, tn, vb, 0);
    ri_gen_params::gen_fp(4, 1, 1, 1.0, par);
    for (int c = 0; c < 4; c++) begin
      ri_gen_params::put32(par, 16 * c, 32'h0000_0000);
      ri_gen_params::put32(par, 16 * c + 4, 32'h3F80_0000);
    end
    l.wt_tiles = tn;
    l.wt_val_bytes = vb;
    if (!run_cmd8(m, l, i, img, par, 0)) return;
    for (int c = 0; c < 4; c++) m.spm[l.in_base + c] = xv[c];
    // run it again with the hand-made input
    begin
      bit [DESC_BITS-1:0] d = l.to_bits();
      for (int j = 0; j < DESC_BYTES; j++)
        m.ext.wr(40'h80_0000_0000 + 64 * ((i + 1) % 16) + j, d[8*j+:8]);
      m.doorbell((i + 2) & 16'hFFFF);
    end
    for (int c = 0; c < 4; c++) begin
      if (m.spm[l.out_base + c] != exp_y[c])
        ri_log::error($sformatf("FP8 hand layer row %0d: output %02h, expected %02h (acc %08h)",
                                c, m.spm[l.out_base + c], exp_y[c], exp_acc[c]));
    end
    ri_log::info("FP8 hand-computed quad sums: 4 rows checked");
  endfunction

  // FP8 output-path cases (numerics chapter, FP8 output and the conversion table):
  // {f, scale, residual (output format), e5m2, inf, act, lo, hi, expected}.
  function automatic void check_fp8_outpath();
    ri_pwl_s t;
    int seg;
    int nbad = 0;
    bit [31:0] cs[14][9] = '{
      // conversion through fmul(f, 1.0): 464 ties to 448 (E4M3), 61440 saturates or
      // becomes infinity (E5M2), NaN gives the format's NaN
      '{32'h43E8_0000, 32'h3F80_0000, 0, 0, 0, ACT_NONE, 0, 0, 32'h7E},
      '{32'h4770_0000, 32'h3F80_0000, 0, 1, 0, ACT_NONE, 0, 0, 32'h7B},
      '{32'h4770_0000, 32'h3F80_0000, 0, 1, 1, ACT_NONE, 0, 0, 32'h7C},
      '{32'h7FC0_0000, 32'h3F80_0000, 0, 0, 0, ACT_NONE, 0, 0, 32'h7F},
      '{32'h7FC0_0000, 32'h3F80_0000, 0, 1, 1, ACT_NONE, 0, 0, 32'h7E},
      // 2^-10 * 1.5 = 1.5 * 2^-10 rounds to E4M3 0x01 (above the tie 2^-10)
      '{32'h3A80_0000, 32'h3FC0_0000, 0, 0, 0, ACT_NONE, 0, 0, 32'h01},
      // residual: -1.0 + E4M3 0x38 (1.0) = +0
      '{32'hBF80_0000, 32'h3F80_0000, 32'h138, 0, 0, ACT_NONE, 0, 0, 32'h00},
      // ReLU: -1.0 gives 0x00; -0 gives 0x00
      '{32'hBF80_0000, 32'h3F80_0000, 0, 0, 0, ACT_RELU, 0, 0, 32'h00},
      '{32'h8000_0000, 32'h3F80_0000, 0, 1, 0, ACT_RELU, 0, 0, 32'h00},
      // clipped ReLU: 1.5 above hi 1.0 gives f2f8(1.0) = 0x38 (E4M3); -3 below lo -1.0
      // gives 0xBC (E5M2 -1.0); -0.5 between keeps its encoding; a subnormal lo reads +0
      // and is written as f2f8(+0) = 0x00 for -1.0
      '{32'h3FC0_0000, 32'h3F80_0000, 0, 0, 0, ACT_CLIP, 32'hBF80, 32'h3F80, 32'h38},
      '{32'hC040_0000, 32'h3F80_0000, 0, 1, 0, ACT_CLIP, 32'hBF80, 32'h3F80, 32'hBC},
      '{32'hBF00_0000, 32'h3F80_0000, 0, 1, 1, ACT_CLIP, 32'hBF80, 32'h3F80, 32'hB8},
      '{32'hBF80_0000, 32'h3F80_0000, 0, 0, 0, ACT_CLIP, 32'h0001, 32'h3F80, 32'h00},
      // clipped ReLU passes NaN
      '{32'h7FC0_0000, 32'h3F80_0000, 0, 0, 0, ACT_CLIP, 32'hBF80, 32'h3F80, 32'h7F}};
    // PWL table: slope 2.0 and offset 0.5 in every segment
    for (int j = 0; j < 64; j++) begin
      t.bp[j] = ri_fp::bf_from_real(-8.0 + 0.25 * j);
      t.slope[j] = 16'h4000;
      t.off[j] = 16'h3F00;
      t.pois[j] = 0;
    end
    foreach (cs[k]) begin
      bit [7:0] y = ri_outpath::fp8_y(cs[k][0], cs[k][1], cs[k][2][8], cs[k][2][7:0],
                                      cs[k][3][0], cs[k][4][0]);
      y = ri_outpath::fp8_act(y, cs[k][5], cs[k][6][15:0], cs[k][7][15:0], t, cs[k][3][0],
                              cs[k][4][0], seg);
      if (y != cs[k][8][7:0]) begin
        ri_log::error($sformatf("FP8 output case %0d: %02h, expected %02h", k, y, cs[k][8][7:0]));
        nbad++;
      end
    end
    // PWL: E4M3 1.0 (0x38): 2 * 1 + 0.5 = 2.5 = 0x42; a NaN gives 0x7F without a look-up
    begin
      bit [7:0] y = ri_outpath::fp8_act(8'h38, ACT_PWL, 0, 0, t, 0, 0, seg);
      if (y != 8'h42 || seg != 36) begin
        ri_log::error($sformatf("FP8 PWL of 1.0: %02h segment %0d, expected 42 segment 36", y,
                                seg));
        nbad++;
      end
      y = ri_outpath::fp8_act(8'h7F, ACT_PWL, 0, 0, t, 0, 0, seg);
      if (y != 8'h7F || seg != -1) begin
        ri_log::error($sformatf("FP8 PWL of NaN: %02h segment %0d", y, seg));
        nbad++;
      end
    end
    ri_log::info($sformatf("FP8 output path: 16 cases, %0d wrong", nbad));
  endfunction

  // Places an FP8 layer's operands in the model's scratchpad (input bytes of the
  // activation format, special_pct percent special; residual of the output format), runs
  // the command through the ring and checks that it completed.
  function automatic bit run_cmd8(ri_ref_model m, ri_layer l, int i, byte unsigned img[],
                                  byte unsigned par[], int special_pct);
    int a = 0;
    bit [DESC_BITS-1:0] d;
    l.in_base = a;
    a += (l.in_h * l.in_row_pitch + 63) / 64 * 64;
    l.wt_base = a;
    a += (img.size() + 63) / 64 * 64;
    l.param_base = a;
    a += (par.size() + 63) / 64 * 64;
    l.res_base = a;
    a += (l.out_h * l.out_row_pitch + 63) / 64 * 64;
    l.out_base = a;
    a += (l.out_h * l.out_row_pitch + 63) / 64 * 64;
    if (a > CFG.SPM_BYTES) begin
      ri_log::error("model test layer does not fit the scratchpad");
      return 0;
    end
    for (int j = 0; j < a; j++) begin
      m.spm[j] = 8'($urandom);
      m.spm_def[j] = 1;
      m.spm_pois[j] = 0;
    end
    if (l.fp8)
      for (int j = 0; j < l.in_h * l.in_row_pitch; j++)
        m.spm[l.in_base + j] = ri_gen_wmat::fp8_val(l.act_e5m2, special_pct);
    if (l.dtype == DT_BF16)
      for (int j = 0; j + 1 < l.in_h * l.in_row_pitch; j += 2) begin
        bit [15:0] v = ri_gen_wmat::bf_val(special_pct);
        m.spm[l.in_base + j] = v[7:0];
        m.spm[l.in_base + j + 1] = v[15:8];
      end
    if (l.out_fp8)
      for (int j = 0; j < l.out_h * l.out_row_pitch; j++)
        m.spm[l.res_base + j] = ri_gen_wmat::fp8_val(l.out_e5m2, special_pct);
    // padding channels: positive normal values
    if (l.fp8)
      for (int y = 0; y < l.in_h; y++)
        for (int x = 0; x < l.in_w; x++)
          for (int c = l.in_c; c < l.cp(); c++)
            m.spm[l.in_base + y * l.in_row_pitch + x * l.in_pix_pitch + c] =
                ri_gen_wmat::fp8_normal(l.act_e5m2) & 8'h7F;
    foreach (img[j]) m.spm[l.wt_base+j] = img[j];
    foreach (par[j]) m.spm[l.param_base+j] = par[j];
    l.tag = i;
    d = l.to_bits();
    for (int j = 0; j < DESC_BYTES; j++) m.ext.wr(40'h80_0000_0000 + 64 * (i % 16) + j, d[8*j+:8]);
    m.doorbell((i + 1) & 16'hFFFF);
    if (m.exp_cpl[$].rec.status != CPL_OK) begin
      ri_log::error($sformatf("layer %0d: status %0d class %0d code %04h for a valid command (%s)",
                              i, m.exp_cpl[$].rec.status, m.exp_cpl[$].rec.err_class,
                              m.exp_cpl[$].rec.err_info[15:0], l.sprint()));
      return 0;
    end
    return 1;
  endfunction

  // One random FP8 layer: operand formats pair (bit 0 activations, bit 1 weights), output
  // kind ok (0 INT8, 1 BF16, 2 E4M3, 3 E5M2 saturating, 4 E5M2 infinity), operand kind
  // opk (0 FP8, 1 INT8, 2 BF16, 3 INT4 weights with INT8 activations).
  function automatic bit run_fp8_layer(ri_ref_model m, ri_gen_layer g, int i, int pair,
                                       int ok, int opk, int special);
    ri_layer                l;
    ri_wmat                 w;
    byte unsigned           img[];
    byte unsigned           par[];
    byte unsigned           tbl[];
    byte unsigned           sct[];
    ri_tile_s               tiles[$];
    ri_fmt_err_s            ferr;
    int                     tn;
    int                     vb;
    int                     end_a;
    longint                 nnz = 0;
    longint                 exp_nz;
    bit                     res;
    ri_gen_wmat::sparsity_e sp = ri_gen_wmat::sparsity_e'(i % ri_gen_wmat::SP_NUM);
    g.fix_mode = i % 3;
    g.fp8 = (opk == 0);
    g.act_e5m2 = pair[0];
    g.wt_e5m2 = pair[1];
    g.dtype = (opk == 2) ? DT_BF16 : DT_INT8;
    g.wt_int4 = (opk == 3);
    g.out_fmt = (ok == 1);
    g.out_fp8 = (ok >= 2);
    g.out_e5m2 = (ok >= 3);
    g.e5m2_inf = (ok == 4);
    g.fix_act = (i / 3) % 4;
    g.residual = ((i / 2) % 2 == 1);
    void'(g.draw(l));
    g.fp8 = 0;
    g.act_e5m2 = 0;
    g.wt_e5m2 = 0;
    g.dtype = DT_INT8;
    g.wt_int4 = 0;
    g.out_fmt = 0;
    g.out_fp8 = 0;
    g.out_e5m2 = 0;
    g.e5m2_inf = 0;
    g.fix_act = -1;
    g.residual = 0;
    res = l.residual_en;
    if (l.fp8)
      w = ri_gen_wmat::gen_fp8(l.out_c, l.kh * l.kw, l.cp(), l.in_c, l.mode == MODE_DEPTHWISE,
                               sp, l.wt_e5m2, special);
    else
      w = ri_gen_wmat::gen(l.out_c, l.kh * l.kw, l.cp(), l.in_c, l.mode == MODE_DEPTHWISE, sp,
                           l.dtype, 0, l.wt_int4);
    ri_bbcsr::encode(w, sp == ri_gen_wmat::SP_DENSE, img, tn, vb,
                     (l.mode == MODE_DEPTHWISE) ? l.cp() : 0);
    if (l.fp_acc())
      ri_gen_params::gen_fp(l.out_c, 1, l.bf_rec(), (l.fp8 ? 8.0 : l.wt_int4 ? 300.0 : 40.0) *
                            $sqrt(real'(l.kdim())), par);
    else if (l.bf_rec())
      ri_gen_params::gen_fp(l.out_c, DT_INT8, 1, 5000.0 * $sqrt(real'(l.kdim())), par);
    else ri_gen_params::gen(l.out_c, l.kdim(), par);
    if (res && !l.bf_rec()) ri_gen_params::gen_residual(par, l.out_c);
    if (l.act == ACT_PWL) begin
      ri_gen_params::gen_pwl(ri_gen_params::pwl_kind_e'(i % 4), l.bf_rec(), tbl);
      par = {par, tbl};
    end
    l.wt_tiles = tn;
    l.wt_val_bytes = vb;
    if (l.wt_int4) begin
      ri_gen_params::gen_scales(l, ri_gen_params::SC_NORMAL, 0, sct);
      if (!run_cmd4(m, l, i, img, par, sct, 0, end_a)) return 0;
    end else if (!run_cmd8(m, l, i, img, par, special)) return 0;
    ri_bbcsr::decode(m.spm, m.spm_pois, l.wt_base, l.br(), l.kc(), tn, vb, tiles, ferr, l.dtype,
                     l.wt_int4);
    if (ferr.fail) ri_log::error($sformatf("layer %0d: FP8 image fails check %0d", i, ferr.check));
    foreach (tiles[t]) nnz += tiles[t].count;
    exp_nz = longint'((l.pixels() + CFG.NUM_LANES - 1) / CFG.NUM_LANES) * nnz * CFG.NUM_LANES;
    if ({m.exp_cpl[$].rec.nz_macs_hi, m.exp_cpl[$].rec.nz_macs_lo} != exp_nz)
      ri_log::error($sformatf("layer %0d: FP8 nz_macs differ", i));
    if (l.fp8) check_fp8_groups(tiles, l.br(), l.kc());
    ri_log::info($sformatf("layer %0d fp8 %s special %0d%%: %s groups=%0d adj=%0d %s", i,
                           ri_gen_wmat::name(sp), special, l.sprint(), m.st_groups, m.st_f8_adj,
                           $sformatf("outputs %0d sat %0d zero %0d", m.st_q_n, m.st_q_sat,
                                     m.st_q_zero)));
    return 1;
  endfunction

  // The FP8 grouping rule against its definition on every segment of one K-slice width:
  // groups cover the segment's quads in stream order, each holds 1..4 (Sensor-hub: 1)
  // quads of pairwise different rows, and a group closes early only when the next quad's
  // row is already in it.
  function automatic void check_fp8_groups(const ref ri_tile_s tiles[$], input int br,
                                           input int kc);
    int ks = CFG.WIN_CH / 4;
    int mq = (CFG.NUM_SLOTS >= 32) ? 4 : 1;
    for (int b = 0; b < br; b++)
      for (int kc0 = 0; kc0 < kc; kc0 += ks) begin
        ri_tile_s seg[$];
        ri_quad_s qs[$];
        ri_quad_s grp[$][$];
        int qi = 0;
        ri_slot_groups::segment(tiles, b, kc0, ks, seg);
        ri_slot_groups::quads(seg, qs, 1);
        ri_slot_groups::fp8_groups(seg, mq, grp);
        foreach (grp[gi]) begin
          bit [3:0] rows = 0;
          if (grp[gi].size() < 1 || grp[gi].size() > mq)
            ri_log::error($sformatf("FP8 group of %0d quads", grp[gi].size()));
          foreach (grp[gi][j]) begin
            if (rows[grp[gi][j].row]) ri_log::error("FP8 group holds a row twice");
            rows[grp[gi][j].row] = 1;
            if (qi >= qs.size() || grp[gi][j].tile != qs[qi].tile || grp[gi][j].row != qs[qi].row)
              ri_log::error("FP8 groups out of stream order");
            qi++;
          end
          if (grp[gi].size() < mq && qi < qs.size() && !rows[qs[qi].row])
            ri_log::error("FP8 group closed before a quad of a new row");
        end
        if (qi != qs.size()) ri_log::error("FP8 groups miss quads of the segment");
      end
  endfunction

  // FP8 layers: every operand pair with every output kind (FP8 operands, 20 layers, some
  // with special values), then FP8 outputs of INT8, BF16 and INT4-weight layers.
  task automatic run_fp8_layers(ri_ref_model m, int i0, int n, ref int n_ok);
    ri_gen_layer g = new();
    int i = i0;
    g.max_hw = (CFG.NUM_LANES < 16) ? 6 : 8;
    g.max_c = (CFG.NUM_LANES < 16) ? 20 : 48;
    g.max_m = (CFG.NUM_LANES < 16) ? 12 : 20;
    g.max_macs = 100000;
    check_fp8_hand(m, i);
    i += 2;
    for (int k = 0; k < n; k++) begin
      if (run_fp8_layer(m, g, i, k % 4, (k / 4) % 5, 0, (k % 3 == 2) ? 10 : 0)) n_ok++;
      i++;
    end
    for (int k = 0; k < 6; k++) begin
      if (run_fp8_layer(m, g, i, 0, 2 + k % 3, 1 + k % 3, 0)) n_ok++;
      i++;
    end
    if (m.st_fp8_layers < n + 1)
      ri_log::error($sformatf("FP8: %0d FP8-operand layers run", m.st_fp8_layers));
  endtask
