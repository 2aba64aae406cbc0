// ri_gls_reset_tb: reset check of the Sensor-hub gate-level netlist (make synth) in Icarus.
// Instances the netlist's ri_npu_top with the ASAP7 cell models and the memory macro
// models; nothing has an initial value, so every register and macro word starts unknown.
// +SCENARIO=together: 400 MHz core and 100 MHz APB clocks, both reset requests low from
// time 0 for RESET_CYCLES core cycles and released together. +SCENARIO=staggered (the
// default): 400 / 300 MHz clocks from 0.2 ns, the requests unknown until 0.1 ns, then
// low; i_rst_n released after 11 core cycles, i_presetn after 14 APB cycles.
// Every other input idle (no AXI response, every AXI ready high). To the end of the run:
// o_pready and o_pslverr 0 or 1 at each APB cycle from the second APB edge in reset; from
// SETTLE_CYCLES core cycles after the later release, every AXI valid, ready and last and
// every interrupt output 0 or 1 at each core cycle, and a channel's address and control
// fields known while its valid is high. From APB_START APB cycles after the later
// release, APB register reads and writes (values from the register chapter, Sensor-hub):
// PREADY within APB_TIMEOUT cycles, PSLVERR as specified, PRDATA known and as specified
// on each read. Reports the first time and the count of each failed check, then
// RESULT: PASS, or RESULT: FAIL and $fatal.
// +SNAPSHOT=<file>: final values of the netlist's top-module nets (all of a flattened
// netlist) in a VCD file; +WAVES=<file>: the bench's signals from time 0 instead.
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
  localparam int unsigned RESET_CYCLES = 32;  // together: core cycles with both requests low
  localparam int unsigned STAG_CLK_START_PS = 200;  // staggered: clocks start
  localparam int unsigned STAG_RST_PS = 100;  // staggered: requests low from here
  localparam int unsigned STAG_CORE_CYCLES = 11;  // staggered: i_rst_n low, core cycles
  localparam int unsigned STAG_APB_CYCLES = 14;  // staggered: i_presetn low, APB cycles
  localparam int unsigned SETTLE_CYCLES = 16;  // after release: 2 synchronizer stages in
                                               // each domain and the output registers
  localparam int unsigned CHECK_CYCLES = 400;  // core cycles checked at least
  localparam int unsigned APB_START = 8;  // APB cycles from the later release to the first
                                          // transfer: the APB side sees the core reset's
                                          // release 4-5 APB edges after it (integration
                                          // guide, Reset); the link reset may still run
  localparam int unsigned APB_TIMEOUT = 128;  // APB cycles a transfer may wait for PREADY

  // ------------------------------------------------------------ scenario
  string       scenario;
  string       snapshot;  // VCD file of the final values
  string       waves = "";  // VCD file of the bench's signals
  int unsigned apb_high_ps;  // APB clock high phase
  int unsigned apb_low_ps;  // APB clock low phase
  int unsigned clk_start_ps;  // first rising core clock edge
  int unsigned pclk_start_ps;  // first rising APB clock edge

  initial begin
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "staggered";
    if (scenario == "together") begin
      apb_high_ps   = 5000;  // 100 MHz
      apb_low_ps    = 5000;
      clk_start_ps  = CORE_HALF_PS;
      pclk_start_ps = 5000;
    end else if (scenario == "staggered") begin
      apb_high_ps   = 1667;  // 300 MHz (3,333 ps)
      apb_low_ps    = 1666;
      clk_start_ps  = STAG_CLK_START_PS;
      pclk_start_ps = STAG_CLK_START_PS;
    end else begin
      apb_high_ps   = 0;
      apb_low_ps    = 0;
      clk_start_ps  = 1;
      pclk_start_ps = 1;
    end
  end

  // ------------------------------------------------------------ clocks and inputs
  logic            clk;
  logic            pclk;
  logic            rst_n;
  logic            presetn;
  logic            psel;
  logic            penable;
  logic            pwrite;
  logic [    11:0] paddr;
  logic [    31:0] pwdata;
  logic [     3:0] pstrb;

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

  // Each clock is low until its first rising edge (the scenario is set at time 0).
  initial begin
    clk = 1'b0;
    #1;
    #(clk_start_ps - 1);
    forever begin
      clk = 1'b1;
      #(CORE_HALF_PS);
      clk = 1'b0;
      #(CORE_HALF_PS);
    end
  end

  initial begin
    pclk = 1'b0;
    #1;
    #(pclk_start_ps - 1);
    forever begin
      pclk = 1'b1;
      #(apb_high_ps);
      pclk = 1'b0;
      #(apb_low_ps);
    end
  end

  // Idle inputs: no AXI response, every AXI ready high; APB from the sequence below.
  ri_npu_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_en    (1'b0),
      .i_pclk       (pclk),
      .i_presetn    (presetn),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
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
  // Control outputs, and the fields a subordinate samples with a valid (address channels:
  // ID, address, length, size, burst; write data: strobes), checked while their valid is
  // high. The first two are checked at every APB cycle, the rest at every core cycle;
  // the last three count failed APB transfers.
  localparam int unsigned NCHK = 18;
  localparam int unsigned C_PREADY = 0;
  localparam int unsigned C_PSLVERR = 1;
  localparam int unsigned C_CORE_LO = 2;  // first core-domain check
  localparam int unsigned C_CORE_HI = 13;  // last core-domain check
  localparam int unsigned C_IRQ_ZERO = 14;
  localparam int unsigned C_TIMEOUT = 15;
  localparam int unsigned C_SLVERR = 16;
  localparam int unsigned C_RDATA = 17;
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
      "o_axi_ar{id,addr,len,size,burst} with o_axi_arvalid",
      "interrupt outputs 0 with IRQ_STATUS read 0",
      "APB transfer without PREADY within the time-out",
      "APB completion with PSLVERR not as specified",
      "APB read completion with PRDATA unknown or not as specified"
  };
  int unsigned n_fail[NCHK];
  int unsigned n_checked;  // core cycles checked
  int unsigned n_apb_checked;  // APB cycles checked
  int unsigned n_xfer;  // transfers completed
  int unsigned n_skipped;  // transfers not run after a time-out
  int unsigned n_bad;
  bit checking;  // the core-domain checks run
  bit apb_checking;  // the APB-domain checks run
  bit seq_done;  // the register sequence has finished
  bit apb_hung;  // a transfer timed out: the rest of the sequence is not run

  always_comb begin
    unknown            = '0;
    unknown[C_PREADY]  = $isunknown(pready);
    unknown[C_PSLVERR] = $isunknown(pslverr);
    unknown[2]         = $isunknown(awvalid);
    unknown[3]         = $isunknown(wvalid);
    unknown[4]         = $isunknown(wlast);
    unknown[5]         = $isunknown(bready);
    unknown[6]         = $isunknown(arvalid);
    unknown[7]         = $isunknown(rready);
    unknown[8]         = $isunknown(irq_done);
    unknown[9]         = $isunknown(irq_ce);
    unknown[10]        = $isunknown(irq_fatal);
    unknown[11]        = (awvalid === 1'b1) && $isunknown({awid, awaddr, awlen, awsize, awburst});
    unknown[12]        = (wvalid === 1'b1) && $isunknown(wstrb);
    unknown[13]        = (arvalid === 1'b1) && $isunknown({arid, araddr, arlen, arsize, arburst});
  end

  // A failed check: counted, and reported the first time.
  task automatic note(input int unsigned c, input string what);
    if (n_fail[c] == 0) begin
      $display("ri_gls_reset_tb: %s at %0t ps%s", name[c], $time, what);
    end
    n_fail[c]++;
  endtask

  // Core-domain outputs at every falling core edge (each changes on a rising edge).
  always @(negedge clk) begin
    if (checking) begin
      n_checked++;
      for (int unsigned c = C_CORE_LO; c <= C_CORE_HI; c++) begin
        if (unknown[c]) begin
          note(c, $sformatf(", core cycle %0d of the check", n_checked));
        end
      end
    end
  end

  // APB outputs in the middle of the low phase of every APB cycle, where the sequence
  // also samples them (inputs change on falling edges, outputs on rising edges).
  always @(negedge pclk) begin
    if (apb_checking) begin
      #(apb_low_ps / 2);
      n_apb_checked++;
      for (int unsigned c = C_PREADY; c <= C_PSLVERR; c++) begin
        if (unknown[c]) begin
          note(c, $sformatf(", APB cycle %0d of the check", n_apb_checked));
        end
      end
    end
  end

  // ------------------------------------------------------------ APB transfers
  // One transfer: setup phase from a falling APB edge, access phase from the next; PREADY,
  // PSLVERR and PRDATA are sampled in the middle of each low phase before the rising edge
  // that ends the cycle; an idle cycle follows. exp_mask selects the PRDATA bits compared
  // (every bit must be known whatever the mask).
  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input bit exp_err, input logic [31:0] exp_rdata,
                          input logic [31:0] exp_mask);
    logic               ready_s;
    logic               err_s;
    logic        [31:0] rdata_s;
    int unsigned        waited;
    string              what;
    if (apb_hung) begin
      n_skipped++;
      return;
    end
    what = $sformatf(" (%s 0x%03h", write ? "write" : "read", addr);
    @(negedge pclk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'h0000_0000;
    pstrb   = write ? strb : 4'h0;
    @(negedge pclk);
    penable = 1'b1;
    waited  = 0;
    forever begin
      #(apb_low_ps / 2);
      ready_s = pready;
      err_s   = pslverr;
      rdata_s = prdata;
      @(posedge pclk);
      if (ready_s === 1'b1 || waited == APB_TIMEOUT) break;
      waited++;
      @(negedge pclk);
    end
    @(negedge pclk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'h000;
    pwdata  = 32'h0000_0000;
    pstrb   = 4'h0;
    if (ready_s !== 1'b1) begin
      note(C_TIMEOUT, $sformatf("%s, PREADY %b after %0d APB cycles)", what, ready_s, waited));
      apb_hung = 1'b1;
      return;
    end
    n_xfer++;
    if (err_s !== exp_err) begin
      note(C_SLVERR, $sformatf("%s: PSLVERR %b, expected %b)", what, err_s, exp_err));
    end
    if (!write && ($isunknown(rdata_s) || ((rdata_s & exp_mask) !== (exp_rdata & exp_mask)))) begin
      note(C_RDATA, $sformatf(
           "%s: 0x%08h, expected 0x%08h under mask 0x%08h)", what, rdata_s, exp_rdata, exp_mask));
    end
  endtask

  task automatic rd(input logic [11:0] addr, input logic [31:0] exp_rdata);
    apb_xfer(1'b0, addr, 32'h0, 4'h0, 1'b0, exp_rdata, 32'hFFFF_FFFF);
  endtask

  task automatic rd_mask(input logic [11:0] addr, input logic [31:0] exp_rdata,
                         input logic [31:0] exp_mask);
    apb_xfer(1'b0, addr, 32'h0, 4'h0, 1'b0, exp_rdata, exp_mask);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] wdata, input logic [3:0] strb);
    apb_xfer(1'b1, addr, wdata, strb, 1'b0, 32'h0, 32'h0);
  endtask

  // A refused access: PSLVERR, and read data zero (register chapter, Access rules).
  task automatic rd_err(input logic [11:0] addr);
    apb_xfer(1'b0, addr, 32'h0, 4'h0, 1'b1, 32'h0, 32'hFFFF_FFFF);
  endtask

  task automatic wr_err(input logic [11:0] addr, input logic [31:0] wdata);
    apb_xfer(1'b1, addr, wdata, 4'hF, 1'b1, 32'h0, 32'h0);
  endtask

  // Register offsets and values: register chapter of the specification (register map and
  // fields, Sensor-hub configuration), as in sw/ri_npu_regs.h.
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_CFG0 = 12'h004;
  localparam logic [11:0] R_CFG1 = 12'h008;
  localparam logic [11:0] R_CTRL = 12'h010;
  localparam logic [11:0] R_STATUS = 12'h014;
  localparam logic [11:0] R_RING_BASE_LO = 12'h020;
  localparam logic [11:0] R_RING_BASE_HI = 12'h024;
  localparam logic [11:0] R_RING_SIZE = 12'h028;
  localparam logic [11:0] R_RING_PROD = 12'h02C;
  localparam logic [11:0] R_RING_CONS = 12'h030;
  localparam logic [11:0] R_CPL_BASE_LO = 12'h034;
  localparam logic [11:0] R_CPL_BASE_HI = 12'h038;
  localparam logic [11:0] R_IRQ_STATUS = 12'h040;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] R_ERR_POLICY = 12'h050;
  localparam logic [11:0] R_ERR_FIRST0 = 12'h060;
  localparam logic [11:0] R_ERR_CLEAR = 12'h070;
  localparam logic [11:0] R_CE_SPM = 12'h074;
  localparam logic [11:0] R_CE_ACC = 12'h078;
  localparam logic [11:0] R_CE_THRESH = 12'h07C;
  localparam logic [11:0] R_INJ_CTRL = 12'h080;
  localparam logic [11:0] R_INJ_MASK_LO = 12'h084;
  localparam logic [11:0] R_INJ_MASK_HI = 12'h088;
  localparam logic [11:0] R_INJ_MASK_X = 12'h08C;
  localparam logic [11:0] R_WDOG_RD = 12'h090;
  localparam logic [11:0] R_WDOG_WR = 12'h094;
  localparam logic [11:0] R_DRAIN_LIMIT = 12'h098;
  localparam logic [11:0] R_SCRUB_CTRL = 12'h0A0;
  localparam logic [11:0] R_SCRUB_INTV = 12'h0A4;
  localparam logic [11:0] R_STARVE_LIMIT = 12'h0A8;
  localparam logic [11:0] R_PERF_CYC_LO = 12'h0C0;
  localparam logic [11:0] R_PERF_CYC_HI = 12'h0C4;
  localparam logic [11:0] R_PERF_BUSY = 12'h0C8;
  localparam logic [11:0] R_PERF_CMDS = 12'h0CC;
  localparam logic [11:0] R_PERF_BAR_LOAD = 12'h0D0;
  localparam logic [11:0] R_UNMAPPED = 12'h100;  // no register at 0x100
  localparam logic [31:0] ID_VALUE = 32'h5249_0100;
  localparam logic [31:0] CFG0_SENSOR = 32'h0404_0404;  // 4 queue entries, banks, lanes, slots
  localparam logic [31:0] CFG1_SENSOR = 32'h0804_0020;  // 8 AXI bytes, 4 KiB acc., 32 KiB spm
  localparam logic [31:0] STATUS_IDLE_MASK = 32'h0000_FF07;  // queue count, fatal, stopped, busy

  // Reset values, then writes and read-backs: field widths, byte strobes, the refused
  // accesses. CTRL.ENABLE and the doorbell stay 0 and the scrubber off, so the AXI port
  // stays idle.
  task automatic reg_sequence();
    // reset values
    rd(R_ID, ID_VALUE);
    rd(R_CFG0, CFG0_SENSOR);
    rd(R_CFG1, CFG1_SENSOR);
    rd(R_CTRL, 32'h0);
    rd_mask(R_STATUS, 32'h0, STATUS_IDLE_MASK);
    rd(R_RING_BASE_LO, 32'h0);
    rd(R_RING_BASE_HI, 32'h0);
    rd(R_RING_SIZE, 32'h4);
    rd(R_RING_PROD, 32'h0);
    rd(R_RING_CONS, 32'h0);
    rd(R_CPL_BASE_LO, 32'h0);
    rd(R_CPL_BASE_HI, 32'h0);
    rd(R_IRQ_STATUS, 32'h0);
    rd(R_IRQ_ENABLE, 32'h0);
    rd(R_ERR_POLICY, 32'h0);
    for (int unsigned i = 0; i < 4; i++) begin
      rd(R_ERR_FIRST0 + 12'(4 * i), 32'h0);
    end
    rd(R_ERR_CLEAR, 32'h0);
    rd(R_CE_SPM, 32'h0);
    rd(R_CE_ACC, 32'h0);
    rd(R_CE_THRESH, 32'h1);
    rd(R_INJ_CTRL, 32'h0);
    rd(R_INJ_MASK_LO, 32'h0);
    rd(R_INJ_MASK_HI, 32'h0);
    rd(R_INJ_MASK_X, 32'h0);
    rd(R_WDOG_RD, 32'h1000);
    rd(R_WDOG_WR, 32'h1000);
    rd(R_DRAIN_LIMIT, 32'h1_0000);
    rd(R_SCRUB_CTRL, 32'h0);
    rd(R_SCRUB_INTV, 32'h400);
    rd(R_STARVE_LIMIT, 32'h10);
    rd(R_PERF_CYC_LO, 32'h0);
    rd(R_PERF_CYC_HI, 32'h0);
    rd(R_PERF_BUSY, 32'h0);
    rd(R_PERF_CMDS, 32'h0);
    for (int unsigned i = 0; i < 4; i++) begin
      rd(R_PERF_BAR_LOAD + 12'(4 * i), 32'h0);
    end
    // writes: reserved and read-zero bits dropped
    wr(R_RING_BASE_LO, 32'hFFFF_FFFF, 4'hF);
    rd(R_RING_BASE_LO, 32'hFFFF_FFC0);
    wr(R_RING_BASE_HI, 32'hFFFF_FFFF, 4'hF);
    rd(R_RING_BASE_HI, 32'h0000_00FF);
    wr(R_RING_SIZE, 32'hFFFF_FFF7, 4'hF);
    rd(R_RING_SIZE, 32'h7);
    wr(R_CPL_BASE_LO, 32'h1234_5678, 4'hF);
    rd(R_CPL_BASE_LO, 32'h1234_5660);
    wr(R_CPL_BASE_HI, 32'h0000_00A5, 4'hF);
    rd(R_CPL_BASE_HI, 32'h0000_00A5);
    wr(R_ERR_POLICY, 32'hFFFF_FFFF, 4'hF);
    rd(R_ERR_POLICY, 32'h0000_001F);
    wr(R_CE_THRESH, 32'hFFFF_1234, 4'hF);
    rd(R_CE_THRESH, 32'h0000_1234);
    wr(R_SCRUB_INTV, 32'hFFFF_FFFF, 4'hF);
    rd(R_SCRUB_INTV, 32'h00FF_FFFF);
    wr(R_STARVE_LIMIT, 32'hFFFF_FFFF, 4'hF);
    rd(R_STARVE_LIMIT, 32'h0000_00FF);
    wr(R_CTRL, 32'h0000_0002, 4'hF);
    rd(R_CTRL, 32'h0000_0002);
    wr(R_CTRL, 32'h0000_0000, 4'hF);
    rd(R_CTRL, 32'h0000_0000);
    // byte strobes: byte 0 of WDOG_RD, byte 1 of WDOG_WR, none of DRAIN_LIMIT
    wr(R_WDOG_RD, 32'hAABB_CCDD, 4'b0001);
    rd(R_WDOG_RD, 32'h0000_10DD);
    wr(R_WDOG_WR, 32'hAABB_CCDD, 4'b0010);
    rd(R_WDOG_WR, 32'h0000_CC00);
    wr(R_DRAIN_LIMIT, 32'hFFFF_FFFF, 4'b0000);
    rd(R_DRAIN_LIMIT, 32'h1_0000);
    // injection mask, then a refused arm: INJ_FIFO with storage ID 63 (none)
    wr(R_INJ_MASK_LO, 32'hFFFF_FFFF, 4'hF);
    rd(R_INJ_MASK_LO, 32'hFFFF_FFFF);
    wr(R_INJ_MASK_HI, 32'h8000_0001, 4'hF);
    rd(R_INJ_MASK_HI, 32'h8000_0001);
    wr(R_INJ_MASK_X, 32'hFFFF_FFFF, 4'hF);
    rd(R_INJ_MASK_X, 32'h0000_01FF);
    wr(R_INJ_CTRL, 32'h0000_0001, 4'hF);
    rd(R_INJ_CTRL, 32'h0000_0001);
    wr_err(R_INJ_CTRL, 32'h0000_0024);
    rd(R_INJ_CTRL, 32'h0000_0001);
    wr(R_INJ_CTRL, 32'h0000_0000, 4'hF);
    rd(R_INJ_CTRL, 32'h0000_0000);
    // refused: write to a read-only register, unmapped and unaligned offsets
    wr_err(R_ID, 32'h0000_0000);
    rd(R_ID, ID_VALUE);
    rd_err(R_UNMAPPED);
    wr_err(R_UNMAPPED, 32'hFFFF_FFFF);
    rd_err(R_CFG0 + 12'h2);
    // write-one-to-clear and write-only registers, then the interrupt outputs enabled
    wr(R_ERR_CLEAR, 32'h0000_0003, 4'hF);
    wr(R_IRQ_STATUS, 32'h0000_000F, 4'hF);
    wr(R_IRQ_ENABLE, 32'h0000_000F, 4'hF);
    rd(R_IRQ_ENABLE, 32'h0000_000F);
    rd(R_IRQ_STATUS, 32'h0);
    rd(R_ERR_FIRST0, 32'h0);
    // IRQ_STATUS read 0 with every enable set: each interrupt output is 0 (register
    // chapter, IRQ_STATUS and IRQ_ENABLE)
    if (!apb_hung && ({irq_done, irq_ce, irq_fatal} !== 3'b000)) begin
      note(C_IRQ_ZERO, $sformatf(" (done %b, ce %b, fatal %b)", irq_done, irq_ce, irq_fatal));
    end
  endtask

  // The APB outputs are checked from the second rising APB edge with i_presetn low: the
  // synchronized APB reset is low from the request, so the front end's state register
  // takes its reset at the first edge (integration guide, Reset).
  task automatic apb_check_start();
    repeat (2) @(posedge pclk);
    @(negedge pclk);
    apb_checking = 1'b1;
  endtask

  // ------------------------------------------------------------ sequence
  initial begin
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = 12'h000;
    pwdata        = 32'h0000_0000;
    pstrb         = 4'h0;
    n_checked     = 0;
    n_apb_checked = 0;
    n_xfer        = 0;
    n_skipped     = 0;
    checking      = 1'b0;
    apb_checking  = 1'b0;
    seq_done      = 1'b0;
    apb_hung      = 1'b0;
    foreach (n_fail[i]) n_fail[i] = 0;
    if ($value$plusargs("WAVES=%s", waves)) begin
      $dumpfile(waves);
      $dumpvars(1, ri_gls_reset_tb);
    end
    #0;
    if (apb_high_ps == 0) begin
      $display("RESULT: FAIL unknown scenario '%s' (together, staggered)", scenario);
      $fatal(1, "ri_gls_reset_tb: unknown scenario");
    end
    $display("ri_gls_reset_tb: scenario %s, APB clock period %0d ps", scenario,
             apb_high_ps + apb_low_ps);
    if (scenario == "together") begin
      // Both requests low from time 0: the synchronizers' outputs are low through the
      // AND with the request before any clock edge.
      rst_n   = 1'b0;
      presetn = 1'b0;
      fork
        apb_check_start();
      join_none
      repeat (RESET_CYCLES) @(posedge clk);
      // release away from the clock edges of each domain
      @(negedge pclk);
      presetn = 1'b1;
      @(negedge clk);
      rst_n = 1'b1;
    end else begin
      rst_n   = 1'bx;
      presetn = 1'bx;
      #(STAG_RST_PS);
      rst_n   = 1'b0;
      presetn = 1'b0;
      fork
        apb_check_start();
      join_none
      fork
        begin
          repeat (STAG_CORE_CYCLES) @(posedge clk);
          @(negedge clk);
          rst_n = 1'b1;
          $display("ri_gls_reset_tb: i_rst_n released at %0t ps", $time);
        end
        begin
          repeat (STAG_APB_CYCLES) @(posedge pclk);
          @(negedge pclk);
          presetn = 1'b1;
          $display("ri_gls_reset_tb: i_presetn released at %0t ps", $time);
        end
      join
    end
    $display("ri_gls_reset_tb: resets released by %0t ps", $time);
    fork
      begin
        repeat (SETTLE_CYCLES) @(negedge clk);
        checking = 1'b1;
      end
      begin
        repeat (APB_START) @(negedge pclk);
        reg_sequence();
        seq_done = 1'b1;
      end
    join
    while (n_checked < CHECK_CYCLES) @(negedge clk);
    repeat (2) @(negedge pclk);
    checking     = 1'b0;
    apb_checking = 1'b0;
    if (waves == "" && $value$plusargs("SNAPSHOT=%s", snapshot)) begin
      $dumpfile(snapshot);
      $dumpvars(1, u_dut);
      #1;
      $dumpflush;
    end
    n_bad = 0;
    for (int unsigned i = 0; i < NCHK; i++) begin
      if (n_fail[i] != 0) begin
        $display("ri_gls_reset_tb: %s: %0d times", name[i], n_fail[i]);
        n_bad++;
      end
    end
    $display("ri_gls_reset_tb: %0d core cycles checked from %0d cycles after release", n_checked,
             SETTLE_CYCLES + 1);
    $display("ri_gls_reset_tb: %0d APB cycles checked from the second APB edge in reset",
             n_apb_checked);
    $display("ri_gls_reset_tb: %0d APB transfers completed, %0d not run", n_xfer, n_skipped);
    if (n_bad != 0 || !seq_done || n_xfer == 0) begin
      $display("RESULT: FAIL %0d of %0d checks failed", n_bad, NCHK);
      $fatal(1, "ri_gls_reset_tb: unknown control output or APB transfer not as specified");
    end
    $display("RESULT: PASS");
    $finish(0);
  end

endmodule
