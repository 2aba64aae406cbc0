// ri_coverage: functional coverage of the test plan. Sampled once per compute command
// (layer shape, kernel, stride, dilation, padding, sparsity pattern, tile and slot-group
// statistics from the reference model), once per DMA command (shape and alignment), and
// once per feature command (operand type, output format, activation and table, pooling
// kind and kernel, residual, BF16 special-value classes read, activation-table segments
// used, BF16 grouping statistics), and once per band-streaming (ext_io) command (band
// count, halo rows, and which stages waited on a barrier: the PERF_BAR_* counters that
// advanced during the command). Every compute command also samples its weight type and,
// with INT4 weights, its group size (cg_wtype); the INT4 tests sample the group-end cases
// they saw (cg_gend): from the accumulator's group stream (a group end on a real tile, on
// a null tile, two group ends of one entry two cycles apart) and from the layer and its
// stored image (a short last group, a fold with a row that has no partial). FP8 (formats
// chapter, FP8 layers): every compute command with FP8 operands or an FP8 output samples
// its operand-format pair, operand type and output format (cg_fp8), each value class of
// the FP8 operands it multiplied and of the FP8 outputs it wrote (cg_fp8_val: zero,
// subnormal, normal, largest finite, infinity, NaN per format), and the FP8 slot-group
// sizes and same-row neighbours of its first pixel group (cg_fp8_grp).
// Coverage is read from the coverage database of a --coverage-user build.
class ri_coverage;
  int mode;
  int kh;
  int kw;
  int stride;
  int dil;
  int pad;
  int in_c;
  int out_c;
  int pixels;
  int sparsity;
  int tiles;
  int groups;
  int split;
  int empty_brows;
  int act;
  int dma_dir;
  int dma_ext_align;
  int dma_spm_align;
  int dma_rows;
  int dma_planes;
  int dma_row_bytes;
  int f_dtype;
  int f_out_fmt;
  int f_act;
  int f_pwl;
  int f_pool;
  int f_pool_k;
  int f_res;
  int f_bf_adj;
  int f_bf_pairs;
  int f_nan_out;
  int f_bclass;
  int f_seg;
  int b_bands;
  int b_halo;
  int b_wait_load;
  int b_wait_in;
  int b_wait_out;
  int b_wait_store;
  int w_type;   // WT_* below
  int w_gsize;  // INT4 group size G (0 without INT4 weights)
  int w_gsize_a8;   // G of a W4A8 command, else -1
  int w_gsize_a16;  // G of a W4A16 command, else -1
  int w_gend;   // GE_* below
  int f8_pair;  // FP8 operands: 2*wt_e5m2 + act_e5m2, else -1
  int f8_ops;   // F8OP_* below: operand type of a command with FP8 operands or output
  int f8_out;   // F8OUT_* below: output format
  int f8_act_cls;  // 8*act_e5m2 + ri_fp8::fclass of an activation multiplied, else -1
  int f8_wt_cls;   // 8*wt_e5m2 + fclass of a weight multiplied, else -1
  int f8_out_cls;  // 8*out_e5m2 + fclass of an FP8 output written, else -1
  int f8_quads;    // quads of an FP8 slot group
  int f8_adj;      // consecutive FP8 groups of a segment sharing a row

  // operand types and output formats of cg_fp8
  localparam int F8OP_INT8 = 0;
  localparam int F8OP_BF16 = 1;
  localparam int F8OP_INT4 = 2;
  localparam int F8OP_FP8 = 3;
  localparam int F8OUT_INT8 = 0;
  localparam int F8OUT_BF16 = 1;
  localparam int F8OUT_E4M3 = 2;
  localparam int F8OUT_E5M2_SAT = 3;
  localparam int F8OUT_E5M2_INF = 4;

  // weight types of cg_wtype
  localparam int WT_INT8 = 0;
  localparam int WT_BF16 = 1;
  localparam int WT_INT4_A8 = 2;
  localparam int WT_INT4_A16 = 3;
  // group-end cases of cg_gend
  localparam int GE_REAL = 0;        // a group end closes a segment with a real tile
  localparam int GE_NULL = 1;        // a group end on a null tile (no tile in the K-slice)
  localparam int GE_LAST_SHORT = 2;  // the last K-slice closes a short last group
  localparam int GE_FOLD_ABSENT = 3; // a fold with a row of the entry not present
  localparam int GE_B2B = 4;         // two group ends of one entry two cycles apart

  covergroup cg_layer;
    cp_mode: coverpoint mode { bins matmul = {0}; bins conv = {1}; bins dw = {2}; }
    cp_kh: coverpoint kh { bins k[] = {[1:7]}; }
    cp_kw: coverpoint kw { bins k[] = {[1:7]}; }
    cp_stride: coverpoint stride { bins s1 = {1}; bins s2 = {2}; }
    cp_dil: coverpoint dil { bins d1 = {1}; bins d2 = {2}; bins d3p = {[3:8]}; }
    cp_pad: coverpoint pad { bins none = {0}; bins p1 = {1}; bins p2p = {[2:6]}; }
    cp_in_c: coverpoint in_c { bins under4 = {[1:3]}; bins one_slice = {[4:16]};
                               bins mid = {[17:64]}; bins multi_slice = {[65:4096]}; }
    cp_out_c: coverpoint out_c { bins partial_brow = {1, 2, 3, 5, 6, 7};
                                 bins some = {[8:32]}; bins many = {[33:4096]}; }
    cp_pixels: coverpoint pixels { bins one = {1}; bins part_group = {[2:15]};
                                   bins groups = {[16:255]}; bins big = {[256:65535]}; }
    cp_sparsity: coverpoint sparsity { bins s[] = {[0:5]}; }
    cp_tiles: coverpoint tiles { bins none = {0}; bins few = {[1:8]}; bins some = {[9:128]};
                                 bins many = {[129:100000]}; }
    cp_split: coverpoint split { bins none = {0}; bins some = {[1:100000]}; }
    cp_empty: coverpoint empty_brows { bins none = {0}; bins some = {[1:100000]}; }
    cp_act: coverpoint act { bins none = {0}; bins relu = {1}; bins clip = {2}; }
    x_k_stride: cross cp_kh, cp_stride;
    x_mode_sp: cross cp_mode, cp_sparsity;
  endgroup

  covergroup cg_dma;
    cp_dir: coverpoint dma_dir { bins load = {0}; bins store = {1}; }
    cp_ext_align: coverpoint dma_ext_align { bins aligned = {0}; bins odd = {[1:255]}; }
    cp_spm_align: coverpoint dma_spm_align { bins aligned = {0}; bins odd = {[1:255]}; }
    cp_rows: coverpoint dma_rows { bins one = {1}; bins more = {[2:65535]}; }
    cp_planes: coverpoint dma_planes { bins one = {1}; bins more = {[2:65535]}; }
    cp_row_bytes: coverpoint dma_row_bytes { bins tiny = {[1:7]}; bins sub_beat = {[8:31]};
                                             bins beats = {[32:511]};
                                             bins bursts = {[512:65535]}; }
    x_dir_align: cross cp_dir, cp_ext_align, cp_spm_align;
  endgroup

  covergroup cg_feat;
    cp_dtype: coverpoint f_dtype { bins int8 = {0}; bins bf16 = {1}; }
    cp_out_fmt: coverpoint f_out_fmt { bins int8 = {0}; bins bf16 = {1}; }
    cp_act: coverpoint f_act { bins none = {0}; bins relu = {1}; bins clip = {2};
                               bins pwl = {3}; }
    cp_pwl: coverpoint f_pwl { bins sigmoid = {0}; bins tanh = {1}; bins gelu = {2};
                               bins random = {3}; }
    cp_pool: coverpoint f_pool { bins compute = {-1}; bins max = {0}; bins avg = {1};
                                 bins gavg = {2}; }
    cp_pool_k: coverpoint f_pool_k { bins k2 = {2}; bins k3 = {3}; bins other = {[4:7]};
                                     bins plane = {0}; }
    cp_res: coverpoint f_res { bins off = {0}; bins on = {1}; }
    cp_bf_adj: coverpoint f_bf_adj { bins none = {0}; bins spaced = {[1:1000000]}; }
    cp_bf_pairs: coverpoint f_bf_pairs { bins none = {0}; bins some = {[1:1000000]}; }
    cp_nan_out: coverpoint f_nan_out { bins none = {0}; bins some = {[1:1000000]}; }
    x_dtype_out: cross cp_dtype, cp_out_fmt;
    x_out_act: cross cp_out_fmt, cp_act;
    x_out_res: cross cp_out_fmt, cp_res;
    x_pool_dtype: cross cp_pool, cp_dtype;
  endgroup

  // one sample per BF16 value class read by a command
  covergroup cg_bclass;
    cp_bclass: coverpoint f_bclass { bins normal = {0}; bins subnormal = {1}; bins zero = {2};
                                     bins inf = {3}; bins nan = {4}; bins huge = {5};
                                     bins tiny = {6}; }
  endgroup

  // one sample per activation-table segment used by a command
  covergroup cg_seg;
    cp_seg: coverpoint f_seg { bins first = {0}; bins inner = {[1:62]}; bins last = {63}; }
    cp_seg_out: coverpoint f_out_fmt { bins int8 = {0}; bins bf16 = {1}; }
    x_seg_out: cross cp_seg, cp_seg_out;
  endgroup

  // one sample per band-streaming command
  covergroup cg_band;
    cp_bands: coverpoint b_bands { bins one = {1}; bins two = {2}; bins few = {[3:4]};
                                   bins many = {[5:65535]}; }
    cp_halo: coverpoint b_halo { bins none = {0}; bins h1_2 = {[1:2]}; bins h3_6 = {[3:6]};
                                 bins h7p = {[7:65535]}; }
    cp_wait_load: coverpoint b_wait_load { bins no = {0}; bins waited = {1}; }
    cp_wait_in: coverpoint b_wait_in { bins no = {0}; bins waited = {1}; }
    cp_wait_out: coverpoint b_wait_out { bins no = {0}; bins waited = {1}; }
    cp_wait_store: coverpoint b_wait_store { bins no = {0}; bins waited = {1}; }
  endgroup

  // one sample per compute command; the group size points take only INT4 commands
  // (w_gsize_a8 / w_gsize_a16 are -1 otherwise)
  covergroup cg_wtype;
    cp_wtype: coverpoint w_type { bins int8 = {WT_INT8}; bins bf16 = {WT_BF16};
                                  bins int4_a8 = {WT_INT4_A8}; bins int4_a16 = {WT_INT4_A16}; }
    cp_gsize: coverpoint w_gsize { bins g32 = {32}; bins g64 = {64}; bins g128 = {128};
                                   bins g256 = {256}; }
    cp_gsize_a8: coverpoint w_gsize_a8 { bins g32 = {32}; bins g64 = {64}; bins g128 = {128};
                                         bins g256 = {256}; }
    cp_gsize_a16: coverpoint w_gsize_a16 { bins g32 = {32}; bins g64 = {64};
                                           bins g128 = {128}; bins g256 = {256}; }
  endgroup

  // one sample per group-end case an INT4 command showed
  covergroup cg_gend;
    cp_gend: coverpoint w_gend { bins real_tile = {GE_REAL}; bins null_tile = {GE_NULL};
                                 bins last_short = {GE_LAST_SHORT};
                                 bins fold_absent = {GE_FOLD_ABSENT};
                                 bins back_to_back = {GE_B2B}; }
    cp_gend_type: coverpoint w_type { bins int4_a8 = {WT_INT4_A8};
                                      bins int4_a16 = {WT_INT4_A16}; }
    x_gend_type: cross cp_gend, cp_gend_type;
  endgroup

  // one sample per compute command with FP8 operands or an FP8 output
  covergroup cg_fp8;
    cp_pair: coverpoint f8_pair { bins e4m3_e4m3 = {0}; bins e5m2_e4m3 = {1};
                                  bins e4m3_e5m2 = {2}; bins e5m2_e5m2 = {3}; }
    cp_ops: coverpoint f8_ops { bins int8 = {F8OP_INT8}; bins bf16 = {F8OP_BF16};
                                bins int4 = {F8OP_INT4}; bins fp8 = {F8OP_FP8}; }
    cp_out: coverpoint f8_out { bins int8 = {F8OUT_INT8}; bins bf16 = {F8OUT_BF16};
                                bins e4m3 = {F8OUT_E4M3}; bins e5m2_sat = {F8OUT_E5M2_SAT};
                                bins e5m2_inf = {F8OUT_E5M2_INF}; }
    cp_res: coverpoint f_res { bins off = {0}; bins on = {1}; }
    cp_act: coverpoint f_act { bins none = {0}; bins relu = {1}; bins clip = {2};
                               bins pwl = {3}; }
    x_pair_out: cross cp_pair, cp_out;
    x_ops_out: cross cp_ops, cp_out;
  endgroup

  // one sample per FP8 value class a command multiplied (activations, weights) or wrote
  covergroup cg_fp8_val;
    cp_act_cls: coverpoint f8_act_cls { bins e4m3_zero = {0}; bins e4m3_sub = {1};
                                        bins e4m3_norm = {2}; bins e4m3_max = {3};
                                        bins e4m3_nan = {5}; bins e5m2_zero = {8};
                                        bins e5m2_sub = {9}; bins e5m2_norm = {10};
                                        bins e5m2_max = {11}; bins e5m2_inf = {12};
                                        bins e5m2_nan = {13}; }
    cp_wt_cls: coverpoint f8_wt_cls { bins e4m3_zero = {0}; bins e4m3_sub = {1};
                                      bins e4m3_norm = {2}; bins e4m3_max = {3};
                                      bins e4m3_nan = {5}; bins e5m2_zero = {8};
                                      bins e5m2_sub = {9}; bins e5m2_norm = {10};
                                      bins e5m2_max = {11}; bins e5m2_inf = {12};
                                      bins e5m2_nan = {13}; }
    cp_out_cls: coverpoint f8_out_cls { bins e4m3_zero = {0}; bins e4m3_sub = {1};
                                        bins e4m3_norm = {2}; bins e4m3_max = {3};
                                        bins e4m3_nan = {5}; bins e5m2_zero = {8};
                                        bins e5m2_sub = {9}; bins e5m2_norm = {10};
                                        bins e5m2_max = {11}; bins e5m2_inf = {12};
                                        bins e5m2_nan = {13}; }
  endgroup

  // one sample per FP8 slot-group size of a command (first pixel group)
  covergroup cg_fp8_grp;
    cp_quads: coverpoint f8_quads { bins q1 = {1}; bins q2 = {2}; bins q3 = {3};
                                    bins q4 = {4}; }
    cp_adj: coverpoint f8_adj { bins none = {0}; bins spaced = {[1:1000000]}; }
  endgroup

  function new();
    cg_fp8 = new();
    cg_fp8_val = new();
    cg_fp8_grp = new();
    cg_wtype = new();
    cg_gend = new();
    cg_band = new();
    cg_layer = new();
    cg_dma = new();
    cg_feat = new();
    cg_bclass = new();
    cg_seg = new();
  endfunction

  function void sample_feat(ri_layer l, int sp, int pk, ri_ref_model m);
    f_dtype = l.dtype;
    f_out_fmt = l.out_fmt;
    f_act = l.act;
    f_pwl = (l.act == ACT_PWL) ? pk : -1;
    f_pool = l.is_pool() ? l.mode : -1;
    f_pool_k = !l.is_pool() ? -1 : (l.mode == POOL_GAVG) ? 0 : l.kh;
    f_res = l.residual_en;
    f_bf_adj = m.st_bf_adj;
    f_bf_pairs = m.st_bf_pairs;
    f_nan_out = m.st_nan_out;
    cg_feat.sample();
    foreach (m.st_bclass[c]) begin
      f_bclass = c;
      cg_bclass.sample();
    end
    foreach (m.st_seg_hits[i]) begin
      f_seg = i;
      cg_seg.sample();
    end
    if (!l.is_pool()) sample_layer(l, sp, m);
    if (!l.is_pool() && (l.fp8 || l.out_fp8)) sample_fp8(l, m);
  endfunction

  // FP8: format pair, operand type, output format, value classes and group sizes of a
  // compute command with FP8 operands or an FP8 output.
  function void sample_fp8(ri_layer l, ri_ref_model m);
    f8_pair = l.fp8 ? 2 * l.wt_e5m2 + l.act_e5m2 : -1;
    f8_ops = l.fp8 ? F8OP_FP8 : l.wt_int4 ? F8OP_INT4 : (l.dtype == DT_BF16) ? F8OP_BF16 :
             F8OP_INT8;
    f8_out = l.out_fp8 ? (!l.out_e5m2 ? F8OUT_E4M3 : l.e5m2_inf ? F8OUT_E5M2_INF :
             F8OUT_E5M2_SAT) : l.out_fmt ? F8OUT_BF16 : F8OUT_INT8;
    cg_fp8.sample();
    f8_act_cls = -1;
    f8_wt_cls = -1;
    f8_out_cls = -1;
    foreach (m.st_f8_in[k]) begin
      f8_act_cls = (k < 16) ? k : -1;
      f8_wt_cls = (k >= 16) ? k - 16 : -1;
      cg_fp8_val.sample();
    end
    f8_act_cls = -1;
    f8_wt_cls = -1;
    foreach (m.st_f8_out[k]) begin
      f8_out_cls = k;
      cg_fp8_val.sample();
    end
    f8_adj = m.st_f8_adj;
    foreach (m.st_f8_grp[q]) begin
      f8_quads = q;
      cg_fp8_grp.sample();
    end
  endfunction

  function void sample_layer(ri_layer l, int sp, ri_ref_model m);
    mode = l.mode;
    kh = l.kh;
    kw = l.kw;
    stride = l.stride;
    dil = l.dil;
    pad = l.pad_top;
    in_c = l.in_c;
    out_c = l.out_c;
    pixels = l.pixels();
    sparsity = sp;
    tiles = m.st_tiles;
    groups = m.st_groups;
    split = m.st_split;
    empty_brows = m.st_empty_brows;
    act = l.act;
    cg_layer.sample();
    sample_wtype(l);
  endfunction

  static function int wtype_of(ri_layer l);
    if (l.wt_int4) return (l.dtype == DT_BF16) ? WT_INT4_A16 : WT_INT4_A8;
    return (l.dtype == DT_BF16) ? WT_BF16 : WT_INT8;
  endfunction

  // Weight type and group size of a compute command.
  function void sample_wtype(ri_layer l);
    w_type = wtype_of(l);
    w_gsize = l.wt_int4 ? l.gsize() : 0;
    w_gsize_a8 = (w_type == WT_INT4_A8) ? w_gsize : -1;
    w_gsize_a16 = (w_type == WT_INT4_A16) ? w_gsize : -1;
    cg_wtype.sample();
  endfunction

  // The group-end cases of an INT4 command: seen[GE_*] set for each case it showed.
  function void sample_gend(ri_layer l, bit seen[5]);
    w_type = wtype_of(l);
    foreach (seen[i])
      if (seen[i]) begin
        w_gend = i;
        cg_gend.sample();
      end
  endfunction

  // A band-streaming command: its band count and halo rows, and the advance of each
  // barrier-wait counter (PERF_BAR_LOAD, _IN, _OUT, _STORE) over the command.
  function void sample_band(ri_layer l, longint bar_delta[4]);
    b_bands = l.n_bands();
    b_halo = l.halo();
    b_wait_load = bar_delta[0] != 0;
    b_wait_in = bar_delta[1] != 0;
    b_wait_out = bar_delta[2] != 0;
    b_wait_store = bar_delta[3] != 0;
    cg_band.sample();
  endfunction

  function void sample_dma(ri_dma_op op, int wby);
    dma_dir = op.dir;
    dma_ext_align = int'(op.ext_addr % wby);
    dma_spm_align = op.spm_addr % wby;
    dma_rows = op.rows;
    dma_planes = op.planes;
    dma_row_bytes = op.row_bytes;
    cg_dma.sample();
  endfunction
endclass
