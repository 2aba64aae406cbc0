// ri_tb_cmn_secded_one: one encoder/decoder pair against an independent Hsiao encoder
// built here from the column rule of the Numerics chapter (SECDED codes): data bit i takes
// the i-th CW-bit value of weight 3, then weight 5, ..., each weight in increasing numeric
// order; check bit j has the unit column. Checks: the check-bit count, encoder output on
// random words, clean words pass, every single flip of every data and check bit on
// random words is corrected (data exact, syndrome = the flipped column, CE only), random
// double flips give UE only with the data returned as stored.
module ri_tb_cmn_secded_one #(
    parameter int unsigned DW     = 65,
    parameter int unsigned CW_EXP = 8
) (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  localparam int unsigned CW    = ri_secded_pkg::check_bits(DW);
  localparam int unsigned WORDS = 40;
  localparam int unsigned DOUBLES = 4000;

  logic [DW-1:0] enc_data;
  logic [CW-1:0] enc_check;
  logic [DW-1:0] dec_in_data;
  logic [CW-1:0] dec_in_check;
  logic [DW-1:0] dec_data;
  logic [CW-1:0] dec_syn;
  logic          dec_ce;
  logic          dec_ue;

  ri_secded_enc #(.DW(DW)) u_enc (.i_data(enc_data), .o_check(enc_check));
  ri_secded_dec #(
      .DW(DW)
  ) u_dec (
      .i_data    (dec_in_data),
      .i_check   (dec_in_check),
      .o_data    (dec_data),
      .o_syndrome(dec_syn),
      .o_ce      (dec_ce),
      .o_ue      (dec_ue)
  );

  logic [CW-1:0] cols[DW];

  task automatic err(input string msg);
    o_errs++;
    if (o_errs < 20) $display("ERROR secded DW %0d: %s", DW, msg);
  endtask

  // columns from the rule, independent of the design's package
  task automatic build_cols();
    int n;
    n = 0;
    for (int w = 3; w <= CW; w += 2)
      for (int v = 0; v < (1 << CW); v++)
        if ($countones(v) == w && n < DW) begin
          cols[n] = CW'(v);
          n++;
        end
    if (n != DW) err($sformatf("only %0d columns of odd weight >= 3", n));
  endtask

  function automatic logic [CW-1:0] ref_check(input logic [DW-1:0] d);
    logic [CW-1:0] c;
    c = '0;
    for (int i = 0; i < DW; i++) if (d[i]) c ^= cols[i];
    return c;
  endfunction

  function automatic logic [DW-1:0] rand_word();
    logic [DW+31:0] d;
    for (int i = 0; i < DW; i += 32) d[i+:32] = $urandom();
    return d[DW-1:0];
  endfunction

  // flip position p of the codeword {check, data}
  task automatic decode(input logic [DW-1:0] d, input logic [CW-1:0] c);
    dec_in_data  = d;
    dec_in_check = c;
    #1;
  endtask

  initial begin
    logic [DW-1:0] d;
    logic [DW-1:0] fd;
    logic [CW-1:0] c;
    logic [CW-1:0] fc;
    int            p;
    int            q;
    int            singles;
    o_done  = 1'b0;
    o_errs  = 0;
    singles = 0;
    wait (i_run === 1'b1);
    if (CW != CW_EXP) err($sformatf("check_bits(%0d) = %0d, expected %0d", DW, CW, CW_EXP));
    build_cols();
    for (int w = 0; w < WORDS; w++) begin
      d = (w == 0) ? '0 : (w == 1) ? '1 : rand_word();
      enc_data = d;
      #1;
      c = ref_check(d);
      if (enc_check !== c) err($sformatf("encoder %h for %h, expected %h", enc_check, d, c));
      decode(d, c);
      if (dec_data !== d || dec_ce !== 1'b0 || dec_ue !== 1'b0 || dec_syn !== '0)
        err($sformatf("clean word %h: data %h ce %b ue %b syn %h", d, dec_data, dec_ce,
                      dec_ue, dec_syn));
      for (p = 0; p < DW + CW; p++) begin
        fd = d;
        fc = c;
        if (p < DW) fd[p] ^= 1'b1;
        else fc[p-DW] ^= 1'b1;
        decode(fd, fc);
        singles++;
        if (dec_data !== d || dec_ce !== 1'b1 || dec_ue !== 1'b0)
          err($sformatf("single flip of bit %0d in %h: data %h ce %b ue %b", p, d, dec_data,
                        dec_ce, dec_ue));
        if (dec_syn !== ((p < DW) ? cols[p] : CW'(1) << (p - DW)))
          err($sformatf("single flip of bit %0d: syndrome %h", p, dec_syn));
      end
    end
    for (int n = 0; n < DOUBLES; n++) begin
      d = rand_word();
      c = ref_check(d);
      p = $urandom_range(0, DW + CW - 1);
      do q = $urandom_range(0, DW + CW - 1); while (q == p);
      fd = d;
      fc = c;
      if (p < DW) fd[p] ^= 1'b1;
      else fc[p-DW] ^= 1'b1;
      if (q < DW) fd[q] ^= 1'b1;
      else fc[q-DW] ^= 1'b1;
      decode(fd, fc);
      if (dec_ue !== 1'b1 || dec_ce !== 1'b0)
        err($sformatf("double flip of bits %0d, %0d: ce %b ue %b", p, q, dec_ce, dec_ue));
      if (dec_data !== fd) err($sformatf("double flip: data not returned as stored"));
      if (dec_syn !== (ref_check(fd) ^ fc)) err("double flip: syndrome");
    end
    $display("secded DW %0d CW %0d: %0d single flips, %0d double flips", DW, CW, singles,
             DOUBLES);
    o_done = 1'b1;
  end
endmodule
