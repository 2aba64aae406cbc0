// ri_tb_axi: sanity testbench of the AXI memory agent and monitor (no DUT). A simple AXI
// manager (ri_axi_mgr_bfm) drives random bursts on several IDs against the memory agent
// with a random latency, reordering and backpressure profile; the manager checks every
// read beat against its shadow memory and per-ID order, the monitor checks the protocol,
// and at the end the write region is read back and compared byte for byte. A directed
// phase then checks the burst rules of ri_err_map on single bursts: a read burst withheld
// for 50 cycles with SLVERR and RPOISON on lane 0 of its third beat, a read burst whose
// last beat alone is withheld for 40 cycles with DECERR, a B withheld for 30 cycles with
// SLVERR (its data must not be applied), and a read withheld for good until released.
`timescale 1ps / 1ps
module ri_tb_axi;
  import ri_pkg::*;
  import ri_tb_cfg_pkg::*;
  import ri_model_pkg::*;
  import ri_env_pkg::*;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1250 clk = ~clk;
  end

  ri_axi_if #(.WB(WB)) axi (.clk(clk));

  // Directed burst-rule checks: one transaction at a time, driven here.
  task automatic rd_burst(int id, longint unsigned a, int len, output longint t_ar,
                          output longint t_beat[$], output bit [1:0] resp[$],
                          output bit [NSUB-1:0] pois[$], input longint cyc0);
    longint c = 0;
    t_beat.delete();
    resp.delete();
    pois.delete();
    axi.arid    <= 4'(id);
    axi.araddr  <= a;
    axi.arlen   <= 8'(len);
    axi.arsize  <= 3'($clog2(WBY));
    axi.arburst <= 2'b01;
    axi.arvalid <= 1'b1;
    axi.rready  <= 1'b1;
    do begin
      @(posedge clk);
      c++;
    end while (!axi.arready);
    t_ar = c;
    axi.arvalid <= 1'b0;
    while (t_beat.size() <= len && c < 5000) begin
      @(posedge clk);
      c++;
      if (axi.rvalid && axi.rready) begin
        t_beat.push_back(c);
        resp.push_back(axi.rresp);
        pois.push_back(axi.rpoison);
      end
    end
  endtask

  task automatic directed(ri_err_map errs, ri_axi_cfg acfg, ri_sparse_mem mem,
                          ri_axi_monitor mon);
    longint t_ar;
    longint tb[$];
    bit [1:0] rs[$];
    bit [NSUB-1:0] ps[$];
    longint unsigned a = 40'h30_0000_0000;
    longint c;
    acfg.ideal();
    errs.clear();
    repeat (20) @(posedge clk);
    // 1. burst hold 50, SLVERR and RPOISON lane 0 on beat 2
    void'(errs.add_rd_rule(7, a, a, 0, 2, AXI_RESP_SLVERR, 16'h1, 50));
    rd_burst(7, a, 3, t_ar, tb, rs, ps, 0);
    if (tb.size() != 4 || tb[0] - t_ar < 50)
      ri_log::error($sformatf("rule 1: %0d beats, first %0d cycles after AR (hold 50)", tb.size(),
                              tb.size() ? tb[0] - t_ar : -1));
    foreach (rs[i])
      if (rs[i] != ((i == 2) ? AXI_RESP_SLVERR : AXI_RESP_OKAY) || ps[i] != ((i == 2) ? 1 : 0))
        ri_log::error($sformatf("rule 1: beat %0d resp %0d poison %0h", i, rs[i], ps[i]));
    if (errs.fires.size() != 1 || errs.fires[0].t_resp < 0)
      ri_log::error("rule 1: firing not logged with its beat");
    // 2. last beat alone held 40 cycles, DECERR on it
    void'(errs.add_rd_rule(-1, a + 4096, a + 4096, 0, ri_err_map::BEAT_LAST, AXI_RESP_DECERR,
                           '0, 40, 1));
    rd_burst(8, a + 4096, 5, t_ar, tb, rs, ps, 0);
    if (tb.size() != 6 || tb[5] - tb[4] < 40 || tb[4] - tb[0] > 10)
      ri_log::error($sformatf("rule 2: %0d beats, last beat %0d cycles after the one before",
                              tb.size(), tb.size() == 6 ? tb[5] - tb[4] : -1));
    foreach (rs[i])
      if (rs[i] != ((i == 5) ? AXI_RESP_DECERR : AXI_RESP_OKAY))
        ri_log::error($sformatf("rule 2: beat %0d resp %0d", i, rs[i]));
    // 3. B held 30 cycles with SLVERR; the data is not applied
    void'(errs.add_wr_rule(9, a + 8192, a + 8192, 0, AXI_RESP_SLVERR, 30));
    mem.wr(a + 8192, 8'h5A);
    axi.awid    <= 4'd9;
    axi.awaddr  <= a + 8192;
    axi.awlen   <= 8'd0;
    axi.awsize  <= 3'($clog2(WBY));
    axi.awburst <= 2'b01;
    axi.awvalid <= 1'b1;
    axi.wdata   <= '1;
    axi.wstrb   <= '1;
    axi.wpoison <= '0;
    axi.wlast   <= 1'b1;
    axi.wvalid  <= 1'b1;
    axi.bready  <= 1'b1;
    c = 0;
    do begin
      @(posedge clk);
      c++;
      if (axi.awready) axi.awvalid <= 1'b0;
      if (axi.wready) axi.wvalid <= 1'b0;
    end while (axi.awvalid || axi.wvalid);
    t_ar = c;
    while (!(axi.bvalid && axi.bready) && c < 5000) begin
      @(posedge clk);
      c++;
    end
    if (c - t_ar < 30 || axi.bresp != AXI_RESP_SLVERR)
      ri_log::error($sformatf("rule 3: B %0d cycles after the data (hold 30), resp %0d",
                              c - t_ar, axi.bresp));
    @(posedge clk);
    if (mem.rd(a + 8192) != 8'h5A) ri_log::error("rule 3: data of an erroring write applied");
    // 4. held until released
    void'(errs.add_rd_rule(10, a + 12288, a + 12288, 0, ri_err_map::BEAT_ALL, 2'b00, '0,
                           ri_err_map::HOLD_FOREVER));
    fork
      rd_burst(10, a + 12288, 1, t_ar, tb, rs, ps, 0);
      begin
        repeat (300) @(posedge clk);
        if (mon.r_beats_id[10] != 0)
          ri_log::error("rule 4: data of a burst held for good was sent");
        errs.release_all();
      end
    join
    if (tb.size() != 2) ri_log::error($sformatf("rule 4: %0d beats after the release", tb.size()));
    ri_log::info($sformatf("burst rules: %0d firings checked", errs.fires.size()));
  endtask

  task automatic run_axi();
    ri_axi_cfg       acfg = new();
    ri_sparse_mem    mem = new();
    ri_sparse_mem    shadow = new();
    ri_err_map       errs = new();
    ri_axi_mem_agent agent;
    ri_axi_monitor   mon;
    ri_axi_mgr_bfm   bfm;
    int              seed = 1;
    int              nrd = 300;
    int              nwr = 150;
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed);
    void'($urandom(seed));
    acfg.randomize_profile();
    ri_log::info({"agent profile: ", acfg.sprint()});
    agent = new(axi, acfg, mem, errs);
    mon = new(axi, CFG.AXI_MAX_RD, CFG.AXI_MAX_WR);
    bfm = new(axi, shadow, CFG.AXI_MAX_RD, CFG.AXI_MAX_WR);
    bfm.rd_lo = 40'h10_0000_0000;
    bfm.wr_lo = 40'h20_0000_0000;
    // the read region holds the same random data in memory and shadow
    for (longint a = bfm.rd_lo; a < bfm.rd_lo + bfm.region; a++) begin
      bit [7:0] v = 8'($urandom);
      mem.wr(a, v);
      shadow.wr(a, v);
    end
    for (longint a = bfm.wr_lo; a < bfm.wr_lo + bfm.region; a++) begin
      mem.wr(a, 8'h00);
      shadow.wr(a, 8'h00);
    end
    axi.rst_n = 1'b0;
    fork
      agent.run();
      mon.run();
    join_none
    repeat (5) @(posedge clk);
    axi.rst_n <= 1'b1;
    fork
      begin
        bfm.run(nrd, nwr);
        // every write applied, then the burst-rule checks (agent and monitor still run)
        repeat (300) @(posedge clk);
        directed(errs, acfg, mem, mon);
      end
      begin
        repeat (400000) @(posedge clk);
        ri_log::error("watchdog: AXI sanity test did not finish");
      end
    join_any
    disable fork;
    // the write region read back
    if (mon.wr_log.size() != nwr + 1)
      ri_log::error($sformatf("monitor logged %0d writes, %0d issued", mon.wr_log.size(),
                              nwr + 1));
    for (longint a = bfm.wr_lo; a < bfm.wr_lo + bfm.region; a++)
      if (mem.rd(a) != shadow.rd(a)) begin
        ri_log::error($sformatf("write region %010h: memory %02h shadow %02h", a, mem.rd(a),
                                shadow.rd(a)));
        break;
      end
    ri_log::info($sformatf("%0d read beats, peak %0d reads / %0d writes outstanding",
                           bfm.n_beats, mon.rd_peak, mon.wr_peak));
    if (mon.rd_peak < 2) ri_log::error("no read concurrency reached");
    ri_log::finish();
    endtask

  initial run_axi();
endmodule
