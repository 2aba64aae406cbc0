// ri_test_reset: reset under traffic. A layer is started and the core and APB resets are
// asserted at a random cycle while its DMA and compute traffic is in flight (one APB
// access is made during the reset and must end with PSLVERR, not hang). After reset the
// rings are programmed again from index 0 and a clean layer must run exactly as the
// model predicts; only bus traffic after the reset is judged.
class ri_test_reset extends ri_test_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    ri_gen_layer        g = new();
    ri_layer            l;
    int                 delay;
    bit          [31:0] v;
    bit                 slverr;
    if (CFG.NUM_LANES < 16) begin
      g.max_hw   = 6;
      g.max_c    = 16;
      g.max_m    = 12;
      g.max_macs = 40000;
    end
    g.fix_mode = 1;
    void'(g.draw(l));
    l = queue_layer(l, ri_gen_wmat::SP_RAND50);
    submit();
    delay = $urandom_range(3000, 200);
    void'($value$plusargs("RESET_AT=%d", delay));
    repeat (delay) @(posedge env.axi_vif.clk);
    ri_log::info($sformatf(
                 "asserting reset %0d cycles after the doorbell, %0d AXI transactions outstanding",
                 delay,
                 env.mon.outstanding()
                 ));
    env.axi_vif.rst_n <= 1'b0;
    repeat (5) @(posedge env.axi_vif.clk);
    // an APB access while the core domain is in reset must complete with PSLVERR
    env.apb.read(REG_ID, v, slverr);
    if (!slverr) ri_log::error("APB read during core reset completed without PSLVERR");
    repeat (20) @(posedge env.axi_vif.clk);
    env.apb_vif.presetn <= 1'b0;
    repeat (8) @(posedge env.apb_vif.pclk);
    env.apb_vif.presetn <= 1'b1;
    @(posedge env.axi_vif.clk);
    env.axi_vif.rst_n <= 1'b1;
    repeat (10) @(posedge env.axi_vif.clk);
    // the model restarts from the memory as the bus left it
    env.model.block_reset(env.mem);
    env.sb.epoch = env.mon.epoch;
    env.irqm.clear();
    prod     = 0;
    spm_next = 0;
    ring_base += 4096;
    cpl_base += 4096;
    init_regs();
    env.apb.rd(REG_RING_CONS, v);
    if (v[15:0] != 0) ri_log::error($sformatf("RING_CONS %0d after reset", v[15:0]));
    void'(g.draw(l));
    l = queue_layer(l, ri_gen_wmat::SP_DENSE);
    submit();
    sample_layer(l, ri_gen_wmat::SP_DENSE);
    wait_done();
  endtask
endclass
