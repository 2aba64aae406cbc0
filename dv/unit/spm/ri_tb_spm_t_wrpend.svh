// t_wrpend: write error reports pending (scratchpad chapter, Write error reports pending).
// Per round, for each write port (DMA_WR, VPP_WR) in turn:
//  1. a partial write on a clean word: pending for the three cycles after its acceptance
//     only, no report;
//  2. a double flip planted in sub-word s of a word by an injected full write, then a
//     partial write of s: exactly one ERR_SPM_UE report for the word, o_wr_pend of that
//     port high from the acceptance to the report and low after it;
//  3. as 2, while every read port reads its own planted uncorrectable word of another bank
//     in the same cycle, so the write's report may wait in its bank's queue behind the
//     report merge.
// The cycle checks of o_wr_pend run in the harness (check_wr_pend); this test adds the
// report count and that every expected write report was seen.

// plant a double flip into sub-word sub of word a with one injected full write
task automatic wp_plant(input int unsigned a, input int unsigned sub);
  logic [NBY-1:0] strb;
  logic [CWB-1:0] mask;
  int unsigned    b0;
  int unsigned    b1;
  b0 = $urandom_range(0, 63);
  do b1 = $urandom_range(0, 63); while (b1 == b0);
  mask = '0;
  mask[b0] = 1'b1;
  mask[b1] = 1'b1;
  // the first written sub-word takes the injection: write sub-words sub and above
  strb = '0;
  for (int s = sub; s < NSUB; s++) strb[s*8+:8] = 8'hFF;
  if (!mem_d.exists(int'(a))) dq[SPM_P_DMA_RD].push_back(wr_req(a, rand_word(), '1, '0));
  drain();
  csr.inj_target = INJ_SPM;
  csr.inj_every  = 1'b0;
  csr.inj_mask   = '0;
  for (int i = 0; i < CWB && i < $bits(csr.inj_mask); i++) csr.inj_mask[i] = mask[i];
  csr.inj_arm    = 1'b1;
  run(2);
  inj_model_mask = mask;
  inj_model_on   = 1'b1;
  dq[SPM_P_WMETA].push_back(wr_req(a, rand_word(), strb, '0));
  drain();
  csr.inj_arm = 1'b0;
  run(4);
endtask

task automatic t_wrpend();
  int unsigned wp[2];
  int unsigned a;
  int unsigned sub;
  int unsigned err0;
  int unsigned seen0;
  int unsigned rd_ports[$];
  logic [NBY-1:0] strb;
  set_limit(8);
  wp[0] = SPM_P_DMA_WR;
  wp[1] = SPM_P_VPP_WR;
  rd_ports = '{SPM_P_DMA_RD, SPM_P_WMETA, SPM_P_WVAL0, SPM_P_WVAL1, SPM_P_WIN, SPM_P_VPP_RD};
  allow_err = 1'b1;
  for (int round = 0; round < 4; round++) begin
    for (int k = 0; k < 2; k++) begin
      // 1. partial write on a clean word
      a = (round * 4 * NB + k * NB + 1) % WORDS;
      sub = $urandom_range(0, NSUB - 1);
      dq[wp[k]].push_back(wr_req(a, rand_word(), '1, '0));
      drain();
      err0 = err_cnt;
      strb = '0;
      strb[sub*8+:8] = 8'h0F;
      dq[wp[k]].push_back(wr_req(a, rand_word(), strb, '0));
      drain();
      if (err_cnt != err0) fail("partial write on a clean word reported an error");
      // 2. partial write on an uncorrectable sub-word
      a = (a + 2 * NB) % WORDS;
      wp_plant(a, sub);
      err0  = err_cnt;
      seen0 = wrep_seen;
      strb  = '0;
      strb[sub*8+:8] = 8'h3C;
      dq[wp[k]].push_back(wr_req(a, rand_word(), strb, '0));
      drain();
      run(10);
      if (err_cnt - err0 != 1 || wrep_seen - seen0 != 1)
        fail($sformatf("port %0d: %0d reports (%0d matched) for one write on a bad sub-word",
                       wp[k], err_cnt - err0, wrep_seen - seen0));
      // 3. the same with uncorrectable reads in the other banks in the same cycle
      a = (a + 2 * NB) % WORDS;
      wp_plant(a, sub);
      for (int r = 0; r < rd_ports.size() && r < NB - 1; r++) begin
        int unsigned ra;
        ra = (a + 1 + r + 4 * NB) % WORDS;
        wp_plant(ra, 0);
      end
      err0  = err_cnt;
      seen0 = wrep_seen;
      for (int r = 0; r < rd_ports.size() && r < NB - 1; r++)
        dq[rd_ports[r]].push_back(rd_req((a + 1 + r + 4 * NB) % WORDS));
      dq[wp[k]].push_back(wr_req(a, rand_word(), strb, '0));
      drain();
      run(20);
      if (wrep_seen - seen0 != 1)
        fail($sformatf("port %0d: write report not seen behind %0d read reports", wp[k],
                       err_cnt - err0 - 1));
      if (err_cnt - err0 != 1 + ((rd_ports.size() < NB - 1) ? rd_ports.size() : NB - 1))
        fail($sformatf("port %0d: %0d reports for one write and the reads", wp[k],
                       err_cnt - err0));
    end
  end
  for (int p = 0; p < P; p++)
    if (wrep_q[p].size() != 0) fail($sformatf("port %0d: %0d write reports never seen", p,
                                              wrep_q[p].size()));
  allow_err = 1'b0;
  $display("wrpend: %0d reports, %0d write reports matched", err_cnt, wrep_seen);
endtask
