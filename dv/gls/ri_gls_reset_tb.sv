// ri_gls_reset_tb: reset check of the Sensor-hub gate-level netlist (make synth) in Icarus.
// Instances the netlist's ri_npu_top with the ASAP7 cell models and the memory macro
// models; nothing has an initial value, so every register and macro word starts unknown.
// Drives the 400 MHz core clock and the 100 MHz APB clock, holds every input at its idle
// value, holds i_rst_n and i_presetn low for RESET_CYCLES core cycles (the top level's
// reset synchronizers assert at once and release two clock edges after the request),
// releases them, and from SETTLE_CYCLES core cycles after the release checks at every
// falling core clock edge, for CHECK_CYCLES cycles, that every valid, ready, last and
// interrupt output is 0 or 1, and that the address and control fields of a channel whose
// valid is high are known. The data outputs may stay unknown while their valid is low.
// Reports the first cycle and the number of cycles each check saw an unknown value, then
// prints RESULT: PASS, or RESULT: FAIL and ends with $fatal.
// Used by syn/run_gls.sh.
`timescale 1ps / 1ps
module ri_gls_reset_tb;

  // Sensor-hub port widths (ri_cfg_pkg: CFG_SENSOR.WORD_BITS, AXI_IDW, AXI_AW, AXI_LENW,
  // one poison bit per SUB_BITS data bits). Icarus cannot read ri_cfg_pkg; a width that
  // differs from the netlist's port is a compile warning, on which syn/run_gls.sh fails.
  localparam int unsigned WB = 64;
  localparam int unsigned NBY = WB / 8;
  localparam int unsigned NSUB = WB / 64;
  localparam int unsigned IDW = 4;
  localparam int unsigned AW = 40;
  localparam int unsigned LENW = 8;

  localparam int unsigned CORE_HALF_PS = 1250;  // 400 MHz
  localparam int unsigned APB_HALF_PS = 5000;  // 100 MHz
  localparam int unsigned RESET_CYCLES = 32;  // core cycles with both requests low
  localparam int unsigned SETTLE_CYCLES = 16;  // after release: 2 synchronizer stages in
                                               // each domain and the output registers
  localparam int unsigned CHECK_CYCLES = 400;

  // ------------------------------------------------------------ clocks and inputs
  logic            clk;
  logic            pclk;
  logic            rst_n;
  logic            presetn;

  // outputs
  logic [    31:0] prdata;
  logic            pready;
  logic            pslverr;
  logic            awvalid;
  logic [ IDW-1:0] awid;
  logic [  AW-1:0] awaddr;
  logic [LENW-1:0] awlen;
  logic [     2:0] awsize;
  logic [     1:0] awburst;
  logic [     3:0] awcache;
  logic [     2:0] awprot;
  logic            wvalid;
  logic [  WB-1:0] wdata;
  logic [ NBY-1:0] wstrb;
  logic            wlast;
  logic [NSUB-1:0] wpoison;
  logic            bready;
  logic            arvalid;
  logic [ IDW-1:0] arid;
  logic [  AW-1:0] araddr;
  logic [LENW-1:0] arlen;
  logic [     2:0] arsize;
  logic [     1:0] arburst;
  logic [     3:0] arcache;
  logic [     2:0] arprot;
  logic            rready;
  logic            irq_done;
  logic            irq_ce;
  logic            irq_fatal;

  initial begin
    clk = 1'b0;
    forever #(CORE_HALF_PS) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    forever #(APB_HALF_PS) pclk = ~pclk;
  end

  // Idle inputs: no APB transfer, no AXI response, every AXI ready high.
  ri_npu_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_en    (1'b0),
      .i_pclk       (pclk),
      .i_presetn    (presetn),
      .i_psel       (1'b0),
      .i_penable    (1'b0),
      .i_pwrite     (1'b0),
      .i_paddr      (12'h000),
      .i_pwdata     (32'h0000_0000),
      .i_pstrb      (4'h0),
      .i_pprot      (3'h0),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(1'b1),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awcache(awcache),
      .o_axi_awprot (awprot),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (1'b1),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .o_axi_wpoison(wpoison),
      .i_axi_bvalid (1'b0),
      .o_axi_bready (bready),
      .i_axi_bid    ({IDW{1'b0}}),
      .i_axi_bresp  (2'b00),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(1'b1),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .i_axi_rvalid (1'b0),
      .o_axi_rready (rready),
      .i_axi_rid    ({IDW{1'b0}}),
      .i_axi_rdata  ({WB{1'b0}}),
      .i_axi_rresp  (2'b00),
      .i_axi_rlast  (1'b0),
      .i_axi_rpoison({NSUB{1'b0}}),
      .o_irq_done   (irq_done),
      .o_irq_ce     (irq_ce),
      .o_irq_fatal  (irq_fatal)
  );

  // ------------------------------------------------------------ checks
  // Control outputs, each checked every cycle, and the fields a subordinate samples with
  // a valid (address channels: ID, address, length, size, burst; write data: strobes),
  // checked while their valid is high.
  localparam int unsigned NCHK = 14;
  logic [NCHK-1:0] unknown;
  string name[NCHK] = '{
      "o_pready",
      "o_pslverr",
      "o_axi_awvalid",
      "o_axi_wvalid",
      "o_axi_wlast",
      "o_axi_bready",
      "o_axi_arvalid",
      "o_axi_rready",
      "o_irq_done",
      "o_irq_ce",
      "o_irq_fatal",
      "o_axi_aw{id,addr,len,size,burst} with o_axi_awvalid",
      "o_axi_wstrb with o_axi_wvalid",
      "o_axi_ar{id,addr,len,size,burst} with o_axi_arvalid"
  };
  int unsigned n_unknown[NCHK];
  int unsigned n_checked;
  int unsigned n_bad;

  always_comb begin
    unknown[0]  = $isunknown(pready);
    unknown[1]  = $isunknown(pslverr);
    unknown[2]  = $isunknown(awvalid);
    unknown[3]  = $isunknown(wvalid);
    unknown[4]  = $isunknown(wlast);
    unknown[5]  = $isunknown(bready);
    unknown[6]  = $isunknown(arvalid);
    unknown[7]  = $isunknown(rready);
    unknown[8]  = $isunknown(irq_done);
    unknown[9]  = $isunknown(irq_ce);
    unknown[10] = $isunknown(irq_fatal);
    unknown[11] = (awvalid === 1'b1) && $isunknown({awid, awaddr, awlen, awsize, awburst});
    unknown[12] = (wvalid === 1'b1) && $isunknown(wstrb);
    unknown[13] = (arvalid === 1'b1) && $isunknown({arid, araddr, arlen, arsize, arburst});
  end

  initial begin
    // Both requests low from time 0: the synchronizers' outputs are low through the AND
    // with the request before any clock edge.
    rst_n     = 1'b0;
    presetn   = 1'b0;
    n_checked = 0;
    foreach (n_unknown[i]) n_unknown[i] = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    // release away from the clock edges of each domain
    @(negedge pclk);
    presetn = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    $display("ri_gls_reset_tb: resets released at %0t ps", $time);
    repeat (SETTLE_CYCLES) @(negedge clk);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      n_checked++;
      for (int i = 0; i < NCHK; i++) begin
        if (unknown[i]) begin
          if (n_unknown[i] == 0)
            $display("ri_gls_reset_tb: %s unknown at %0t ps, %0d core cycles after release",
                     name[i], $time, SETTLE_CYCLES + n_checked);
          n_unknown[i]++;
        end
      end
    end
    n_bad = 0;
    for (int i = 0; i < NCHK; i++) begin
      if (n_unknown[i] != 0) begin
        $display("ri_gls_reset_tb: %s unknown in %0d of %0d cycles", name[i], n_unknown[i],
                 n_checked);
        n_bad++;
      end
    end
    $display("ri_gls_reset_tb: %0d core cycles checked from %0d cycles after release",
             n_checked, SETTLE_CYCLES + 1);
    if (n_bad != 0) begin
      $display("RESULT: FAIL %0d of %0d checks saw an unknown value", n_bad, NCHK);
      $fatal(1, "ri_gls_reset_tb: unknown control output");
    end
    $display("RESULT: PASS");
    $finish(0);
  end

endmodule
