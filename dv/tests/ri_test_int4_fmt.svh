// ri_test_int4_fmt: weight-format checks on an INT4 image at the top level (formats chapter,
// INT4 weights and Format checks; weight stream decoder chapter, Format checks). A 1x1
// convolution with INT4 weights (random 50 % zeros, so counts of both parities) is queued,
// one header of its image is corrupted in external memory before the load, and the
// compute command must abort with class FORMAT, err_info {block row, tile position,
// check} and err_addr the scratchpad address of the header the chapter names:
//   +CHECK=popcount  an odd count c of a tile of block row 0 raised to c + 1, pattern
//                    unchanged: POPCOUNT at that tile's header (ceil((c+1)/2) = ceil(c/2),
//                    so the row's value bytes still add up: POPCOUNT is the only check
//                    that fails).
//   +CHECK=valbytes  an even count c < 16 of a tile of block row 1 (0 with one block row)
//                    raised to c + 1 with one more pattern bit: popcount matches, but the
//                    row's INT4 byte sum (ceil(count/2) per tile) grows by one byte, so
//                    VAL_BYTES at the header of the row's last tile.
// The model's prediction (which the scoreboard compares) must be the chapter's; the
// first-error capture and the error log are checked. A clean INT4 layer after it (other
// scratchpad region, other group size) must run exactly as the model predicts (the abort
// flushed the partials and sums with the banks). +WT=a8|a16 selects the activations.
class ri_test_int4_fmt extends ri_test_err_base;
  string check = "popcount";
  string wts = "a8";

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("CHECK=%s", check));
    void'($value$plusargs("WT=%s", wts));
    max_cycles = 2000000;
  endfunction

  function ri_layer shape(int gs);
    bit dt = (wts == "a16");
    ri_layer l = ri_test_int4::mk(MODE_CONV, 1, ri_test_int4::cp_for(1, gs, 2, 0),
                                  (CFG.NUM_LANES < 16) ? 12 : 16, gs, dt);
    l.residual_en = 0;
    return l;
  endfunction

  virtual task body();
    ri_layer      l;
    ri_int4_img   img = new();
    int           gs = 32 << $urandom_range(3);
    int           idx;
    int           k;
    int           brow = -1;
    int           tpos = 0;
    int           chk;
    longint       hoff = 0;
    bit [31:0]    info;
    longint       addr;
    byte unsigned h[] = new[4];
    spm_next = 0;
    l = shape(gs);
    l = queue_feat(l, ri_gen_wmat::SP_RAND50, 0, ri_gen_params::PWL_SIGMOID, 0);
    idx = next_idx() - 1;
    img.read(env.mem, l, feat_wt_ext);
    case (check)
      "popcount": begin
        chk = FMT_POPCOUNT;
        for (int i = img.row_first[0]; i < img.row_first[0] + img.row_n[0] && brow < 0; i++)
          if (img.t[i].cnt % 2 == 1 && img.t[i].cnt < 16) begin
            ri_int4_img::tile_s x = img.t[i];
            h = '{x.pat[7:0], x.pat[15:8], 8'(x.cnt + 1), 8'((x.cnt + 1) >> 8)};
            ri_int4_img::patch(env, img.ea + x.hoff, h);
            brow = 0;
            tpos = x.pos;
            hoff = x.hoff;
            ri_log::info($sformatf("int4 fmt: tile %0d of block row 0 count %0d -> %0d", x.pos,
                                   x.cnt, x.cnt + 1));
          end
      end
      "valbytes": begin
        int b = (img.br > 1) ? 1 : 0;
        chk = FMT_VAL_BYTES;
        for (int i = img.row_first[b]; i < img.row_first[b] + img.row_n[b] && brow < 0; i++)
          if (img.t[i].cnt % 2 == 0 && img.t[i].cnt < 16) begin
            ri_int4_img::tile_s x = img.t[i];
            ri_int4_img::tile_s xl = img.t[img.row_first[b] + img.row_n[b] - 1];
            bit [15:0] p = x.pat;
            for (int e = 15; e >= 0; e--)
              if (!p[15-e]) begin
                p[15-e] = 1'b1;
                break;
              end
            h = '{p[7:0], p[15:8], 8'(x.cnt + 1), 8'((x.cnt + 1) >> 8)};
            ri_int4_img::patch(env, img.ea + x.hoff, h);
            brow = b;
            tpos = xl.pos;
            hoff = xl.hoff;
            ri_log::info($sformatf({"int4 fmt: tile %0d of block row %0d count %0d -> %0d ",
                                    "(pattern %04h -> %04h); the row's last tile is %0d"}, x.pos,
                                   b, x.cnt, x.cnt + 1, x.pat, p, xl.pos));
          end
      end
      default: ri_log::error({"int4 fmt: unknown +CHECK=", check});
    endcase
    if (brow < 0) begin
      ri_log::error({"int4 fmt: no tile to corrupt for ", check});
      return;
    end
    clear_first();
    submit();
    k = rec_k(idx);
    info = {16'(brow), 12'(tpos), 4'(chk)};
    addr = l.wt_base + hoff;
    if (env.model.exp_cpl[k].rec.err_class != ERR_FORMAT ||
        env.model.exp_cpl[k].rec.err_info != info || env.model.exp_cpl[k].rec.err_addr_lo != addr)
      ri_log::error($sformatf({"int4 fmt: the reference model predicts class %0d info %08h ",
                               "addr %05h, the decoder chapter %0d %08h %05h"},
                              env.model.exp_cpl[k].rec.err_class,
                              env.model.exp_cpl[k].rec.err_info,
                              env.model.exp_cpl[k].rec.err_addr_lo, ERR_FORMAT, info, addr));
    wait_done();
    check_case({"int4 format ", check}, idx, CPL_ABORTED, ERR_FORMAT);
    check_log_case({"int4 format ", check}, ERR_FORMAT, SRC_WSD);
    // a clean INT4 layer in a fresh region
    begin
      ri_layer l2 = shape(32 << ((gsel_next(gs)) % 4));
      spm_next = (spm_next + 4095) / 4096 * 4096;
      l2 = queue_feat(l2, ri_gen_wmat::SP_RAND50);
      submit();
      wait_done();
      check_case("int4 clean layer after the format error", next_idx() - 2, CPL_OK, ERR_NONE);
    end
  endtask

  static function int gsel_next(int gs);
    return ri_test_int4::gsel_of(gs) + 1;
  endfunction
endclass
