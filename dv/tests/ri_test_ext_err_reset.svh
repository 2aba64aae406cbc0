// ri_test_ext_err_reset: core reset under band-streaming traffic. A six-band streaming
// layer runs under 200-cycle memory; once a band load, a band compute and a band store
// are in flight together (AXI monitor and MAC probe; the test fails if they never are,
// and checks it again at the reset cycle), the core reset is asserted; the AXI memory
// model is reset with it (integration chapter, AXI traffic across a core reset). One APB
// access made during the core reset must end with PSLVERR. After reset the rings are
// programmed again from index 0, the scratchpad contents count as unknown, and a new
// streaming layer (its weights, parameters and buffers loaded again) must run exactly as
// the model predicts; only bus traffic after the reset is judged.
class ri_test_ext_err_reset extends ri_test_ext_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    ext_s      s;
    bit        ok;
    bit [31:0] v;
    bit        slverr;
    longint    t_rst;
    ri_layer   l = (WBY == 32) ? conv1x1(12, 16, 64, 64) : conv1x1(12, 8, 16, 16);
    l.kh = 3;
    l.kw = 3;
    l.pad_top = 1;
    l.pad_left = 1;
    s = queue_ext(l, 2, ri_gen_wmat::SP_RAND50);
    env.prb.log_dense = 1;
    submit();
    wait_all_in_flight(200000, ok);
    if (!ok) ri_log::error("load, compute and store never in flight together");
    repeat ($urandom_range(20)) @(posedge env.axi_vif.clk);
    t_rst = env.cycle();
    if (!all_in_flight_at("core reset", t_rst, 24))
      ri_log::error("reset not under traffic: load, compute and store not all in flight");
    env.axi_vif.rst_n <= 1'b0;
    repeat (5) @(posedge env.axi_vif.clk);
    env.prb.log_dense = 0;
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
    prod      = 0;
    spm_next  = 0;
    ring_base += 4096;
    cpl_base  += 4096;
    init_regs();
    env.apb.rd(REG_RING_CONS, v);
    if (v[15:0] != 0) ri_log::error($sformatf("RING_CONS %0d after reset", v[15:0]));
    l = (WBY == 32) ? ext_conv1x1(7, 16, 40, 36, 8) : ext_conv1x1(7, 6, 12, 8, 8);
    l.kh = 3;
    l.kw = 3;
    l.pad_top = 1;
    l.pad_left = 1;
    l.stride = 2;
    l.out_h = 4;
    l.out_w = (l.in_w + 2 - 3) / 2 + 1;
    l.out_row_pitch = l.out_w * l.out_pix_pitch + 8;
    s = queue_ext(l, 1, ri_gen_wmat::SP_RAND50, 3, 1);
    submit();
    wait_done();
    check_case("streaming layer after reset", s.idx, CPL_OK, ERR_NONE);
  endtask
endclass
