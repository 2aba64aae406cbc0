// ri_gen_params: per-output-channel parameter records (formats chapter, per-channel
// parameters). Multiplier and shift are drawn so that typical accumulators land inside
// the INT8 range with some saturation; clip bounds are ordered.
class ri_gen_params;
  static function void gen(int m, int kdim, output byte unsigned img[]);
    img = new[16 * m];
    for (int c = 0; c < m; c++) begin
      int bias = $urandom_range(4000) - 2000;
      int mult = $urandom_range(32'h3FFF_FFFF, 32'h0100_0000);
      int shift;
      byte zp = byte'($urandom_range(40) - 20);
      byte lo = byte'($urandom_range(60) - 100);
      byte hi = byte'($urandom_range(100, 10));
      // accumulators grow like sqrt(kdim)*128*128: scale them to about +-128
      shift = 31 + $clog2(kdim + 1) / 2 + 6 + $urandom_range(2);
      if ($urandom_range(15) == 0) mult = -mult;
      if ($urandom_range(15) == 0) shift = $urandom_range(20);
      if (shift > 63) shift = 63;
      for (int i = 0; i < 4; i++) begin
        img[16 * c + i] = 8'(bias >> (8 * i));
        img[16 * c + 4 + i] = 8'(mult >> (8 * i));
      end
      img[16 * c + 8] = 8'(shift);
      img[16 * c + 9] = zp;
      img[16 * c + 10] = lo;
      img[16 * c + 11] = hi;
      for (int i = 12; i < 16; i++) img[16 * c + i] = 0;
    end
  endfunction
endclass
