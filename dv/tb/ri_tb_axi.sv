// ri_tb_axi: sanity testbench of the AXI memory agent and monitor (no DUT). A simple AXI
// manager (ri_axi_mgr_bfm) drives random bursts on several IDs against the memory agent
// with a random latency, reordering and backpressure profile; the manager checks every
// read beat against its shadow memory and per-ID order, the monitor checks the protocol,
// and at the end the write region is read back and compared byte for byte.
`timescale 1ps / 1ps
module ri_tb_axi;
  import ri_tb_cfg_pkg::*;
  import ri_model_pkg::*;
  import ri_env_pkg::*;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1250 clk = ~clk;
  end

  ri_axi_if #(.WB(WB)) axi (.clk(clk));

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
      bfm.run(nrd, nwr);
      begin
        repeat (400000) @(posedge clk);
        ri_log::error("watchdog: AXI sanity test did not finish");
      end
    join_any
    disable fork;
    // every write applied, then read back
    repeat (300) @(posedge clk);
    if (mon.wr_log.size() != nwr)
      ri_log::error($sformatf("monitor logged %0d writes, %0d issued", mon.wr_log.size(), nwr));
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
