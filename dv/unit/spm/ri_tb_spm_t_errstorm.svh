// t_errstorm: uncorrectable reports arriving faster than the report merge takes them
// (scratchpad chapter, Error reports: the report merge moves one report per cycle; a bank
// holds its reads while its error queue lacks room, so no report is lost).
// Per round, words are planted with a double flip in one sub-word (wp_plant of t_wrpend):
// ERRSTORM_K words for each of the six read ports, all in one bank per port (port r uses
// bank (r + round) mod NB), and ERRSTORM_K words for each write port (DMA_WR, VPP_WR) in
// the next banks. Then every port gets its requests at once: the read ports read their
// words back to back, the write ports write part of the planted sub-word of theirs
// (read-modify-write). Every read and every partial write on a planted sub-word must be
// reported exactly once, with its requester in info[19:16] (harness, check_report), the
// write ports stay pending until their reports have left o_err (harness, check_wr_pend),
// and reads return the words poisoned. The probe (bank error-queue fill level, the
// chapter's depth SPM_RD_LAT + 1) must show a full error queue at least once, else the
// burst did not reach the case the test is for.
localparam int unsigned ERRSTORM_K = 6;
localparam int unsigned ERRQ_DEPTH_SPEC = SPM_RD_LAT + 1;

int unsigned es_full_cyc;  // bank-cycles with a full error queue
int unsigned es_hold_cyc;  // bank-cycles in which the bank had no room for a read
int unsigned es_nord_cyc;  // bank-cycles granting a write that reads nothing without room

for (genvar b = 0; b < NB; b++) begin : g_errq_probe
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (32'(u_dut.g_bank[b].u_bank.errq_cnt) == ERRQ_DEPTH_SPEC) es_full_cyc++;
      if (u_dut.g_bank[b].u_bank.o_rd_room === 1'b0) es_hold_cyc++;
      if (u_dut.g_bank[b].u_bank.o_rd_room === 1'b0 &&
          (u_dut.g_bank[b].u_bank.o_grant & u_dut.g_bank[b].u_bank.i_req_nord) != '0)
        es_nord_cyc++;
    end
  end
end

task automatic t_errstorm();
  int unsigned rd_ports[6];
  int unsigned wr_ports[2];
  int unsigned row[NB];
  int unsigned words[P][$];
  int unsigned subs[P][$];
  int unsigned err0;
  int unsigned seen0;
  int unsigned nrep;
  int unsigned nwrep;
  logic [NBY-1:0] strb;
  set_limit(8);
  rd_ports   = '{SPM_P_DMA_RD, SPM_P_WMETA, SPM_P_WVAL0, SPM_P_WVAL1, SPM_P_WIN, SPM_P_VPP_RD};
  wr_ports   = '{SPM_P_DMA_WR, SPM_P_VPP_WR};
  allow_err  = 1'b1;
  strict_rep = 1'b1;
  es_full_cyc = 0;
  es_hold_cyc = 0;
  es_nord_cyc = 0;
  foreach (row[b]) row[b] = 1;
  for (int round = 0; round < 3; round++) begin
    for (int p = 0; p < P; p++) begin
      words[p].delete();
      subs[p].delete();
    end
    // plant: each port's words in its own bank, each word once
    for (int i = 0; i < 6; i++) begin
      int unsigned b;
      b = (i + round) % NB;
      for (int j = 0; j < ERRSTORM_K; j++) begin
        int unsigned a;
        int unsigned s;
        a = (row[b] * NB + b) % WORDS;
        row[b]++;
        s = $urandom_range(0, NSUB - 1);
        wp_plant(a, s);
        words[rd_ports[i]].push_back(a);
        subs[rd_ports[i]].push_back(s);
      end
    end
    for (int i = 0; i < 2; i++) begin
      int unsigned b;
      b = (6 + i + round) % NB;
      for (int j = 0; j < ERRSTORM_K; j++) begin
        int unsigned a;
        int unsigned s;
        a = (row[b] * NB + b) % WORDS;
        row[b]++;
        s = $urandom_range(0, NSUB - 1);
        wp_plant(a, s);
        words[wr_ports[i]].push_back(a);
        subs[wr_ports[i]].push_back(s);
      end
    end
    // the burst: every port at once, back to back
    err0  = err_cnt;
    seen0 = wrep_seen;
    for (int i = 0; i < 6; i++)
      foreach (words[rd_ports[i]][j]) dq[rd_ports[i]].push_back(rd_req(words[rd_ports[i]][j]));
    // full writes (they read nothing) into the read ports' banks, ahead of the partial
    // ones: granted while those banks hold their reads for error-queue room
    for (int i = 0; i < 2; i++)
      for (int j = 0; j < ERRSTORM_K; j++) begin
        int unsigned b;
        int unsigned a;
        b = (j + round) % NB;
        a = (row[b] * NB + b) % WORDS;
        row[b]++;
        dq[wr_ports[i]].push_back(wr_req(a, rand_word(), '1, '0));
      end
    for (int i = 0; i < 2; i++)
      foreach (words[wr_ports[i]][j]) begin
        strb = '0;
        strb[subs[wr_ports[i]][j]*8+:8] = 8'h3C;
        dq[wr_ports[i]].push_back(wr_req(words[wr_ports[i]][j], rand_word(), strb, '0));
      end
    drain();
    run(8 * ERRSTORM_K * NB);
    nrep  = err_cnt - err0;
    nwrep = wrep_seen - seen0;
    $display("errstorm round %0d: %0d reports (%0d of writes), %0d predicted still missing",
             round, nrep, nwrep, exp_rep.size());
    if (nrep != 8 * ERRSTORM_K)
      fail($sformatf("round %0d: %0d reports for %0d uncorrectable reads and writes", round,
                     nrep, 8 * ERRSTORM_K));
    if (nwrep != 2 * ERRSTORM_K)
      fail($sformatf("round %0d: %0d write reports matched, expected %0d", round, nwrep,
                     2 * ERRSTORM_K));
  end
  foreach (wr_ports[i])
    if (wrep_q[wr_ports[i]].size() != 0)
      fail($sformatf("port %0d: %0d write reports never seen", wr_ports[i],
                     wrep_q[wr_ports[i]].size()));
  $display("errstorm: %0d bank-cycles with a full error queue (depth %0d), %0d holding reads",
           es_full_cyc, ERRQ_DEPTH_SPEC, es_hold_cyc);
  if (es_full_cyc == 0) fail("errstorm: no error queue was ever full: the burst missed its case");
  $display("errstorm: %0d writes that read nothing granted without error-queue room",
           es_nord_cyc);
  if (es_nord_cyc == 0) fail("errstorm: no write was granted while its bank held its reads");
  strict_rep = 1'b0;
  allow_err  = 1'b0;
endtask
