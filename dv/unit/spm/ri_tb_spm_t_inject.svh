// t_inject: directed error injection through i_csr (target INJ_SPM, single shot).
//  1. single data-bit flip on a full write: o_inj_done once; the next write (arm still
//     high) is clean; the first read returns exact data and counts one correction, a
//     second read after the write-back counts none.
//  2. double data-bit flip on a full write: the read returns the sub-word as stored with
//     poison, one ERR_SPM_UE report (SRC_SPM, byte address, syndrome, sub-word); a second
//     read returns it poisoned again with no report and no correction.
//  3. the same two cases on a partial write of the last sub-word (read-modify-write).
//  4. when the mask field covers the poison and check bits: a flipped poison bit and a
//     flipped check bit are corrected.
// The expected syndrome comes from this file's own Hsiao columns (column rule of the
// Numerics chapter, SECDED codes).

// column of protected bit i of the 65-bit sub-word code: weight-3 8-bit values in
// increasing order, then weight 5, ...; check bit j: the unit column
function automatic logic [7:0] spm_col(input int unsigned i);
  int unsigned n;
  n = 0;
  if (i >= 65) return 8'(1 << (i - 65));
  for (int w = 3; w <= 8; w += 2)
    for (int v = 0; v < 256; v++)
      if ($countones(v) == w) begin
        if (n == i) return 8'(v);
        n++;
      end
  return 8'h00;
endfunction

int unsigned inj_word_n;

// one injected write then reads; kind 1 single, 2 double; partial: strobes of the last
// sub-word only
task automatic inj_case(input int unsigned bitpos0, input int unsigned bitpos1,
                        input bit dbl, input bit partial);
  int unsigned   a;
  int unsigned   b;
  int unsigned   ce0;
  int unsigned   err0;
  int unsigned   done0;
  int unsigned   sub;
  logic [WB-1:0] d;
  logic [NBY-1:0] strb;
  logic [CWB-1:0] mask;
  // two fresh words in different banks: a (injected) and b (written while still armed)
  a = (inj_word_n * 2 * NB + 1 + inj_word_n) % WORDS;
  b = (a + 2 * NB + 1) % WORDS;
  inj_word_n++;
  dq[SPM_P_DMA_WR].push_back(wr_req(a, rand_word(), '1, '0));
  dq[SPM_P_VPP_WR].push_back(wr_req(b, rand_word(), '1, '0));
  drain();
  mask = '0;
  mask[bitpos0] = 1'b1;
  if (dbl) mask[bitpos1] = 1'b1;
  sub  = partial ? NSUB - 1 : 0;
  strb = '1;
  if (partial) begin
    strb = '0;
    strb[sub*8+:8] = 8'h3C;
  end
  d = rand_word();
  csr.inj_target = INJ_SPM;
  csr.inj_every  = 1'b0;
  csr.inj_mask   = '0;
  for (int i = 0; i < CWB && i < $bits(csr.inj_mask); i++) csr.inj_mask[i] = mask[i];
  csr.inj_arm    = 1'b1;
  run(2);
  done0          = inj_done_cnt;
  inj_model_mask = mask;
  inj_model_on   = 1'b1;
  dq[SPM_P_DMA_WR].push_back(wr_req(a, d, strb, '0));
  drain();
  // still armed: this write must not be injected
  dq[SPM_P_VPP_WR].push_back(wr_req(b, rand_word(), '1, '0));
  drain();
  csr.inj_arm = 1'b0;
  run(4);
  if (inj_done_cnt - done0 != 1)
    fail($sformatf("o_inj_done pulsed %0d times for one armed shot", inj_done_cnt - done0));
  allow_ce  = 1'b1;
  allow_err = 1'b1;
  ce0  = ce_cnt;
  err0 = err_cnt;
  dq[SPM_P_WIN].push_back(rd_req(a));
  drain();
  run(20);
  if (!dbl) begin
    if (ce_cnt - ce0 != 1) fail($sformatf("single flip at bit %0d (partial %0d): %0d corrections",
                                          bitpos0, partial, ce_cnt - ce0));
    if (err_cnt != err0) fail("single flip reported as uncorrectable");
  end else begin
    if (err_cnt - err0 != 1)
      fail($sformatf("double flip at bits %0d, %0d (partial %0d): %0d reports", bitpos0,
                     bitpos1, partial, err_cnt - err0));
    else begin
      err_evt_t e;
      e = err_log[err_log.size()-1];
      if (e.cls != ERR_SPM_UE) fail($sformatf("report class %0d", e.cls));
      if (e.src != SRC_SPM) fail($sformatf("report source %0d", e.src));
      if (e.addr != AXI_AW'(a * NBY)) fail($sformatf("report address %h expected %h", e.addr,
                                                     a * NBY));
      if (e.info[7:0] != 8'(sub)) fail($sformatf("report sub-word %0d expected %0d",
                                                 e.info[7:0], sub));
      if (e.info[15:8] != (spm_col(bitpos0) ^ spm_col(bitpos1)))
        fail($sformatf("report syndrome %h expected %h", e.info[15:8],
                       spm_col(bitpos0) ^ spm_col(bitpos1)));
    end
    if (ce_cnt != ce0) fail("double flip counted as a correction");
  end
  // second read of both words: no correction, no report
  ce0  = ce_cnt;
  err0 = err_cnt;
  dq[SPM_P_WMETA].push_back(rd_req(a));
  dq[SPM_P_WVAL0].push_back(rd_req(b));
  drain();
  run(20);
  if (ce_cnt != ce0) fail($sformatf("bits %0d/%0d partial %0d: correction on the second read "
                                    , bitpos0, bitpos1, partial));
  if (err_cnt != err0) fail("uncorrectable word reported twice");
  allow_ce  = 1'b0;
  allow_err = 1'b0;
endtask

task automatic t_inject();
  int unsigned b0;
  int unsigned b1;
  set_limit(8);
  inj_word_n = 0;
  for (int n = 0; n < 6; n++) begin
    b0 = $urandom_range(0, 63);
    do b1 = $urandom_range(0, 63); while (b1 == b0);
    inj_case(b0, b1, 1'b0, 1'b0);
    inj_case(b0, b1, 1'b1, 1'b0);
    inj_case(b0, b1, 1'b0, 1'b1);
    inj_case(b0, b1, 1'b1, 1'b1);
  end
  if ($bits(csr.inj_mask) >= CWB) begin
    inj_case(64, 0, 1'b0, 1'b0);                           // poison bit
    inj_case(65 + $urandom_range(0, 7), 0, 1'b0, 1'b0);    // a check bit
    inj_case(64, 65 + $urandom_range(0, 7), 1'b1, 1'b0);   // poison and a check bit
  end else begin
    fail($sformatf("inj_mask holds %0d bits: poison and check bits cannot be injected",
                   $bits(csr.inj_mask)));
  end
  $display("inject: %0d corrections, %0d reports, %0d injections", ce_cnt, err_cnt,
           inj_done_cnt);
endtask
