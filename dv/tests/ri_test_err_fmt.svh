// ri_test_err_fmt: the weight-format checks at the top level, one corrupt image per run
// (+CHECK=popcount|colrange|ptrorder|ptrbound). A dense 1x1 convolution with three block
// rows is encoded, one field of its image is corrupted before the load, and the compute
// command must abort with class FORMAT: err_info = {block row, tile position, check} and
// err_addr the scratchpad address of the failing item, as the weight stream decoder
// chapter defines them (header for POPCOUNT, column index for COL_RANGE, pointer for the
// pointer checks). A clean layer after it must run exactly as the model predicts (the
// abort flushed the partial sums with the banks). The outputs of the aborted layer are
// not stored (undefined). The model predicts the record and the capture; the test also
// checks that its prediction is the chapter's.
//   popcount  count field of tile position P of block row 0 set to 15 (dense: 16 stored)
//   colrange  column index of the middle tile of block row 1 set to the tile-column count
//   ptrorder  tile field of pointer 2 set one below pointer 1
//   ptrbound  tile field of pointer 0 set above the stored tile count
// +SLICE=1 doubles the input channels, so every block row spans two K-slices, and puts the
// popcount error in the second K-slice of block row 0 (position 20 of 32 at Vision-
// inference, 5 of 8 at Sensor-hub).
class ri_test_err_fmt extends ri_test_err_base;
  string  check = "popcount";
  int     exp_check;
  int     exp_brow;
  int     exp_tpos;
  longint exp_off;  // offset of the failing item in the image
  int     bad_pos;  // popcount: tile position in block row 0
  int     multi;    // two K-slices per block row

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("CHECK=%s", check));
    void'($value$plusargs("SLICE=%d", multi));
    if (multi != 0) bad_pos = (WBY == 32) ? 20 : 5;
    else bad_pos = (WBY == 32) ? 9 : 2;
  endfunction

  static function int rd32(const ref byte unsigned img[], input int a);
    return {img[a+3], img[a+2], img[a+1], img[a]};
  endfunction

  static function void wr32(ref byte unsigned img[], input int a, input int v);
    for (int i = 0; i < 4; i++) img[a+i] = 8'(v >> (8 * i));
  endfunction

  virtual function void corrupt(ri_layer l, ref byte unsigned img[], input int tiles);
    int br = l.br();
    int kc = l.kc();
    int ho = ri_bbcsr::hdr_off(br);
    int co = ri_bbcsr::col_off(br, tiles);
    case (check)
      "popcount": begin
        int t = bad_pos;  // block row 0 starts at tile 0
        img[ho+4*t+2] = 8'd15;
        img[ho+4*t+3] = 8'd0;
        exp_check = FMT_POPCOUNT;
        exp_brow = 0;
        exp_tpos = t;
        exp_off = ho + 4 * t;
      end
      "colrange": begin
        int t0 = rd32(img, 8 * 1);
        int t1 = rd32(img, 8 * 2);
        int t = t0 + (t1 - t0) / 2;
        img[co+2*t] = 8'(kc);
        img[co+2*t+1] = 8'(kc >> 8);
        exp_check = FMT_COL_RANGE;
        exp_brow = 1;
        exp_tpos = t - t0;
        exp_off = co + 2 * t;
      end
      "ptrorder": begin
        wr32(img, 8 * 2, rd32(img, 8 * 1) - 1);
        exp_check = FMT_PTR_ORDER;
        exp_brow = 2;
        exp_tpos = 0;
        exp_off = 8 * 2;
      end
      "ptrbound": begin
        wr32(img, 0, tiles + 1);
        exp_check = FMT_PTR_BOUND;
        exp_brow = 0;
        exp_tpos = 0;
        exp_off = 0;
      end
      default: ri_log::error({"unknown +CHECK=", check});
    endcase
  endfunction

  function ri_layer fmt_layer();
    if (WBY == 32) return conv1x1(4, 4, (multi != 0) ? 128 : 64, 12);
    return conv1x1(2, 2, (multi != 0) ? 32 : 16, 12);
  endfunction

  // Queues and runs the corrupt layer; returns its ring index.
  task run_corrupt(output int idx, output ri_layer l);
    bit [31:0] info;
    longint addr;
    int k;
    l = fmt_layer();
    l = queue_layer_x(l, ri_gen_wmat::SP_DENSE, 0);
    idx = next_idx() - 1;
    clear_first();
    submit();
    k = rec_k(idx);
    info = {16'(exp_brow), 12'(exp_tpos), 4'(exp_check)};
    addr = l.wt_base + exp_off;
    // the model's prediction is what the scoreboard compares; the chapter's values are
    // checked below as well
    if (env.model.exp_cpl[k].rec.err_class != ERR_FORMAT ||
        env.model.exp_cpl[k].rec.err_info != info || env.model.exp_cpl[k].rec.err_addr_lo != addr)
      ri_log::error($sformatf({"reference model predicts class %0d info %08h addr %05h, the ",
                               "weight decoder chapter %0d %08h %05h"},
                              env.model.exp_cpl[k].rec.err_class,
                              env.model.exp_cpl[k].rec.err_info,
                              env.model.exp_cpl[k].rec.err_addr_lo, ERR_FORMAT, info, addr));
    wait_done();
    check_case({"format ", check}, idx, CPL_ABORTED, ERR_FORMAT);
    check_log_case({"format ", check}, ERR_FORMAT, SRC_WSD);
  endtask

  // A clean layer in a fresh part of the scratchpad, stored and checked by the model.
  task run_clean();
    ri_layer l2 = (WBY == 32) ? conv1x1(4, 4, 48, 20) : conv1x1(2, 3, 12, 8);
    spm_next = (spm_next + 4095) / 4096 * 4096;
    l2 = queue_layer(l2, ri_gen_wmat::SP_RAND50);
    submit();
    wait_done();
  endtask

  virtual task body();
    int idx;
    ri_layer l;
    run_corrupt(idx, l);
    run_clean();
  endtask
endclass
