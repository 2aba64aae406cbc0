// ri_tb_top: top-level testbench of Rialto-NPU. Instances ri_npu_top in the configuration
// of the build (RI_CONFIG_SENSOR selects Sensor-hub) with a 400 MHz core clock and an
// asynchronous 100 MHz APB clock (periods 2.5 ns and 10.07 ns, so the phases drift), the
// AXI, APB and interrupt interfaces, and runs the test named by +TEST=<name> with the seed
// +SEED=<n>. The test prints the final RESULT line. A test may stop the core clock (held
// low) or change its period through ri_test_apb_ctl, which also receives the
// register-access probes of the APB reset and clock-stop tests.
`timescale 1ps / 1ps
module ri_tb_top;
  import ri_tb_cfg_pkg::*;
  import ri_model_pkg::*;
  import ri_env_pkg::*;
  import ri_tests_pkg::*;

  localparam int unsigned APB_HALF_PS = 5035;

  logic clk;
  logic pclk;

  // core clock: half period ri_test_apb_ctl::core_half_ps (1250 ps unless a test changes
  // it); while core_stop is set the clock stays low
  initial begin
    clk = 1'b0;
    forever begin
      #(ri_test_apb_ctl::core_half_ps);
      if (clk || !ri_test_apb_ctl::core_stop) clk = ~clk;
    end
  end

  initial begin
    pclk = 1'b0;
    #(1777);
    forever #(APB_HALF_PS) pclk = ~pclk;
  end

  ri_axi_if #(.WB(WB)) axi (.clk(clk));
  ri_apb_if            apb (.pclk(pclk));
  ri_irq_if            irq (.clk(clk));

  ri_npu_top #(
    .CONFIG(`ifdef RI_CONFIG_SENSOR 1 `else 0 `endif)
  ) u_dut (
    // core clock, reset and test
    .i_clk         (clk),
    .i_rst_n       (axi.rst_n),
    .i_test_en     (irq.test_en),
    // APB
    .i_pclk        (pclk),
    .i_presetn     (apb.presetn),
    .i_psel        (apb.psel),
    .i_penable     (apb.penable),
    .i_pwrite      (apb.pwrite),
    .i_paddr       (apb.paddr),
    .i_pwdata      (apb.pwdata),
    .i_pstrb       (apb.pstrb),
    .i_pprot       (apb.pprot),
    .o_prdata      (apb.prdata),
    .o_pready      (apb.pready),
    .o_pslverr     (apb.pslverr),
    // AXI write address
    .o_axi_awvalid (axi.awvalid),
    .i_axi_awready (axi.awready),
    .o_axi_awid    (axi.awid),
    .o_axi_awaddr  (axi.awaddr),
    .o_axi_awlen   (axi.awlen),
    .o_axi_awsize  (axi.awsize),
    .o_axi_awburst (axi.awburst),
    .o_axi_awcache (axi.awcache),
    .o_axi_awprot  (axi.awprot),
    // AXI write data and response
    .o_axi_wvalid  (axi.wvalid),
    .i_axi_wready  (axi.wready),
    .o_axi_wdata   (axi.wdata),
    .o_axi_wstrb   (axi.wstrb),
    .o_axi_wlast   (axi.wlast),
    .o_axi_wpoison (axi.wpoison),
    .i_axi_bvalid  (axi.bvalid),
    .o_axi_bready  (axi.bready),
    .i_axi_bid     (axi.bid),
    .i_axi_bresp   (axi.bresp),
    // AXI read address
    .o_axi_arvalid (axi.arvalid),
    .i_axi_arready (axi.arready),
    .o_axi_arid    (axi.arid),
    .o_axi_araddr  (axi.araddr),
    .o_axi_arlen   (axi.arlen),
    .o_axi_arsize  (axi.arsize),
    .o_axi_arburst (axi.arburst),
    .o_axi_arcache (axi.arcache),
    .o_axi_arprot  (axi.arprot),
    // AXI read data
    .i_axi_rvalid  (axi.rvalid),
    .o_axi_rready  (axi.rready),
    .i_axi_rid     (axi.rid),
    .i_axi_rdata   (axi.rdata),
    .i_axi_rresp   (axi.rresp),
    .i_axi_rlast   (axi.rlast),
    .i_axi_rpoison (axi.rpoison),
    // interrupts
    .o_irq_done    (irq.irq_done),
    .o_irq_ce      (irq.irq_ce),
    .o_irq_fatal   (irq.irq_fatal)
  );

  // ------------------------------------------------------------ probes of internal nets
  // Read-only views for the race and alignment tests (ports of the units as wired in the
  // top level, plus the scrubber's request handshake inside the scratchpad).
  for (genvar i = 0; i < 8; i++) begin : g_err_probe
    assign irq.p_err_valid[i] = u_dut.unit_err[i].valid;
    assign irq.p_err_cls[i]   = u_dut.unit_err[i].cls;
    assign irq.p_err_src[i]   = u_dut.unit_err[i].src;
    assign irq.p_err_addr[i]  = 40'(u_dut.unit_err[i].addr);
    assign irq.p_err_info[i]  = u_dut.unit_err[i].info;
  end
  assign irq.p_flush       = u_dut.flush;
  assign irq.p_dma_abort   = u_dut.dma_abort;
  assign irq.p_dma_idle    = u_dut.dma_idle;
  assign irq.p_dma_wr_hs   = u_dut.spm_req_valid[ri_pkg::SPM_P_DMA_WR] &
      u_dut.spm_req_ready[ri_pkg::SPM_P_DMA_WR];
  assign irq.p_dma_wr_addr = 32'(u_dut.spm_req_addr[ri_pkg::SPM_P_DMA_WR]);
  assign irq.p_scrub_hs    = u_dut.u_spm.scrub_valid & u_dut.u_spm.scrub_ready;
  assign irq.p_scrub_addr  = 32'(u_dut.u_spm.scrub_addr);
  assign irq.p_vpp_rd_wait = u_dut.spm_req_valid[ri_pkg::SPM_P_VPP_RD] &
      ~u_dut.spm_req_ready[ri_pkg::SPM_P_VPP_RD];
  assign irq.p_tile_hs     = (|u_dut.tile_valid) & u_dut.tile_ready;
  assign irq.p_mac_valid   = u_dut.mac_valid;
  assign irq.p_sw_abort    = u_dut.csr_pulse.sw_abort;
  assign irq.p_busy        = u_dut.cp_sts.busy;
  assign irq.p_cur_tag     = u_dut.cp_sts.cur_tag;
  // command processor internals (observation only): record hand-over to the completion
  // writer, and the band sequencer's finished-load and finished-store counters. The
  // gate-level build (RI_GLS, syn/run_gls.sh) has no such nets: they read zero there, so
  // the tests that use them (overlap and band-error tests) do not run on the netlist.
`ifndef RI_GLS
  assign irq.p_rec_take    = u_dut.u_cp.rec_push & u_dut.u_cp.rec_ready;
  assign irq.p_rec_tag     = u_dut.u_cp.rec.tag;
  assign irq.p_band_ld     = u_dut.u_cp.u_band.n_ld_r;
  assign irq.p_band_st     = u_dut.u_cp.u_band.n_sd_r;
`else
  assign irq.p_rec_take    = 1'b0;
  assign irq.p_rec_tag     = '0;
  assign irq.p_band_ld     = '0;
  assign irq.p_band_st     = '0;
`endif
  // register-access probes (observation only, timing of the APB reset and clock-stop
  // tests): the core side of the request CDC hands an access to the register file; the
  // register file hands a response to the response CDC. Not on the netlist.
`ifndef RI_GLS
  initial ri_test_apb_ctl::probes = 1'b1;
  always @(posedge clk) begin
    if (u_dut.u_ras.u_req_cdc.o_dst_valid && u_dut.u_ras.u_req_cdc.i_dst_ready)
      ri_test_apb_ctl::n_req_take++;
    if (u_dut.u_ras.u_rsp_cdc.i_src_valid && u_dut.u_ras.u_rsp_cdc.o_src_ready)
      ri_test_apb_ctl::n_rsp_give++;
  end
  // link-reset probes (observation only, classification of the overlapping-reset test):
  // the values before this APB edge, i.e. those the link-reset state machine acts on
  logic lnk_both_q = 1'b0;
  always @(posedge pclk) begin
    logic both;
    both = !u_dut.u_ras.apb_rst_s_n && !u_dut.u_ras.core_rst_p_n;
    if (both && !lnk_both_q) begin
      if (ri_test_apb_ctl::n_lnk_both == 0) begin
        ri_test_apb_ctl::lnk_both_state  = u_dut.u_ras.lnk_state_r.name();
        ri_test_apb_ctl::lnk_both_echoed = u_dut.u_ras.lnk_echoed;
      end
      ri_test_apb_ctl::n_lnk_both++;
    end
    lnk_both_q = both;
  end
`endif

  initial begin
    ri_env       env;
    ri_test_base t;
    string       name;
    int          seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "layer";
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed);
    void'($urandom(seed));
    // both resets fall shortly after time 0, so the asynchronous assertion of the reset
    // synchronizers takes effect before the first clock edge (registers start random)
    // +POR_TEST_EN (diagnosis only, not used by tests.list): hold the test enable during
    // the first reset edge so it bypasses every reset synchronizer and clears them all
    axi.rst_n = 1'b1;
    apb.presetn = 1'b1;
    irq.test_en = $test$plusargs("POR_TEST_EN");
    #100;
    axi.rst_n = 1'b0;
    apb.presetn = 1'b0;
    #100;
    irq.test_en = 1'b0;
    env = new(axi, apb, irq);
    t = make_test(name, env);
    if (t == null) begin
      $display("RESULT: FAIL unknown test %s", name);
      $finish;
    end
    t.run();
  end
endmodule
