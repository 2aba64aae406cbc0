// t_scrub: the whole scratchpad is written, then the scrubber runs (interval 1) during
// random traffic with a single-bit injection on every write: reads stay exact and no
// uncorrectable report appears. Then, with the ports idle, one word gets a single flip
// and another a double flip by injected writes; the scrubber alone must find both within
// one pass (one correction, one ERR_SPM_UE report from SRC_SCRUB with the word's byte
// address), and later port reads see them written back: exact data with no correction,
// and the poisoned word returned poisoned with no second report.
task automatic t_scrub();
  int unsigned x;
  int unsigned y;
  int unsigned ce0;
  int unsigned err0;
  logic [CWB-1:0] m;
  set_limit(8);
  init_words(0, WORDS);
  win_words = 4 * NB;
  win_base  = 0;
  csr.scrub_interval = 24'd1;
  csr.scrub_en       = 1'b1;
  allow_ce           = 1'b1;
  csr.inj_target     = INJ_SPM;
  csr.inj_every      = 1'b1;
  csr.inj_mask       = '0;
  csr.inj_mask[$urandom_range(0, 63)] = 1'b1;
  csr.inj_arm        = 1'b1;
  gen_on = 1'b1;
  run(4000);
  gen_on = 1'b0;
  drain();
  csr.inj_arm = 1'b0;
  if (err_cnt != 0) fail("uncorrectable report during scrubbed traffic");
  // rewrite the window cleanly (injected single flips gone), then plant two errors
  init_words(win_base, win_words);
  x = WORDS / 2 + 3;
  y = WORDS / 2 + 2 * NB + 5;
  csr.scrub_en = 1'b0;
  // corrections of the traffic phase are still draining from the pending count (one
  // o_ce pulse per cycle, up to 255 pending)
  run(300);
  ce0  = ce_cnt;
  err0 = err_cnt;
  csr.inj_every = 1'b0;
  m = '0;
  m[$urandom_range(0, 63)] = 1'b1;
  csr.inj_mask = '0;
  csr.inj_mask[63:0] = m[63:0];
  csr.inj_arm = 1'b1;
  inj_model_mask = m;
  inj_model_on   = 1'b1;
  dq[SPM_P_DMA_WR].push_back(wr_req(x, rand_word(), '1, '0));
  drain();
  csr.inj_arm = 1'b0;
  run(4);
  m = '0;
  m[5]  = 1'b1;
  m[40] = 1'b1;
  csr.inj_mask = '0;
  csr.inj_mask[63:0] = m[63:0];
  csr.inj_arm = 1'b1;
  inj_model_mask = m;
  inj_model_on   = 1'b1;
  dq[SPM_P_DMA_WR].push_back(wr_req(y, rand_word(), '1, '0));
  drain();
  csr.inj_arm = 1'b0;
  allow_err = 1'b1;
  csr.scrub_en = 1'b1;
  run(WORDS + 200);
  csr.scrub_en = 1'b0;
  run(10);
  if (ce_cnt - ce0 != 1) fail($sformatf("scrubber pass: %0d corrections, expected 1",
                                        ce_cnt - ce0));
  if (err_cnt - err0 != 1) fail($sformatf("scrubber pass: %0d reports, expected 1",
                                          err_cnt - err0));
  else begin
    if (err_log[err_log.size()-1].src != SRC_SCRUB)
      fail($sformatf("report source %0d, expected SRC_SCRUB", err_log[err_log.size()-1].src));
    if (err_log[err_log.size()-1].addr != AXI_AW'(y * NBY))
      fail($sformatf("report address %h", err_log[err_log.size()-1].addr));
  end
  ce0  = ce_cnt;
  err0 = err_cnt;
  dq[SPM_P_WIN].push_back(rd_req(x));
  dq[SPM_P_VPP_RD].push_back(rd_req(y));
  drain();
  run(10);
  if (ce_cnt != ce0) fail("scrubbed word corrected again by a port read");
  if (err_cnt != err0) fail("scrubbed uncorrectable word reported again");
  $display("scrub: %0d corrections, %0d reports in total", ce_cnt, err_cnt);
endtask
