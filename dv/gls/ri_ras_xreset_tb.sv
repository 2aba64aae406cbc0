// ri_ras_xreset_tb: four-state reset check of the register block's gate-level netlist
// (lint/ras_xreset.tcl) in Icarus. The netlist, its configuration and its port widths come
// from the command file that script writes; no register has an initial value. Clocks: core
// 400 MHz, APB +APB_MHZ (default 300), both running from 0.2 ns. i_rst_n and i_presetn are
// unknown until 0.1 ns, then low; i_rst_n is released +CORE_RST core cycles and i_presetn
// +APB_RST APB cycles after the clocks start (defaults 11 and 14: both low together for 8
// APB cycles), 100 ps after a clock edge. Every other input is idle. Then APB transfers:
// ID, CFG0, CFG1 and reset values read, RW registers written (byte strobes, reserved bits)
// and read back, and refused accesses (unmapped, unaligned, a write to RO: PSLVERR, data
// zero). Expected values: ri_reg_pkg and the register chapter, never the netlist. An ID
// read that starts within five APB edges of the core reset's release may fail and is
// retried (integration guide, Reset). Checked from the last reset's release (no settling
// time: that section has every output reset from the first clock edge in reset), 1 ps after
// every edge of either clock: each bit of o_pready, o_pslverr, o_irq_*, o_csr, o_csr_pulse
// is 0 or 1, o_prdata known while o_pready is not 0 in an access phase; at the end the
// interrupt outputs are low (no event input, so IRQ_STATUS is zero). Reports the first
// time and count of unknown samples per output, wrong reads and hung transfers, then
// RESULT: PASS, or RESULT: FAIL and $fatal. Run by make elab (iverilog -g2012 -Wall
// -Wno-timescale: the netlist and ri_reg_pkg have no timescale; any warning fails).
`timescale 1ps / 1fs
module ri_ras_xreset_tb;
  import ri_reg_pkg::*;

  localparam int unsigned CONFIG = `RI_XR_CONFIG;  // 0 Vision-inference, 1 Sensor-hub
  // port widths of the netlist (command file of lint/ras_xreset.tcl)
  localparam int unsigned CSR_W = `RI_XR_W_O_CSR;
  localparam int unsigned PULSE_W = `RI_XR_W_O_CSR_PULSE;
  localparam int unsigned STS_W = `RI_XR_W_I_CP_STS;
  localparam int unsigned EVT_W = `RI_XR_W_I_CP_EVT;
  localparam int unsigned ERR_W = `RI_XR_W_I_ERR;
  localparam int unsigned INJ_W = `RI_XR_W_I_INJ_DONE;
  localparam int unsigned LOST_W = `RI_XR_W_I_ERR_LOST;
  localparam int unsigned AW = `RI_XR_W_I_PADDR;
  localparam int unsigned DW = `RI_XR_W_I_PWDATA;
  localparam int unsigned SW = `RI_XR_W_I_PSTRB;
  localparam int unsigned PW = `RI_XR_W_I_PPROT;

  // ------------------------------------------------------------ timing
  localparam real CORE_MHZ = 400.0;
  localparam real CLK_START_PS = 200.0;  // first rising edge of both clocks
  localparam real RST_LOW_PS = 100.0;  // both reset inputs low from here
  localparam real DRIVE_PS = 100.0;  // inputs change this long after a clock edge
  localparam real SAMPLE_PS = 1.0;  // checks this long after a clock edge
  localparam int unsigned XFER_TIMEOUT = 200;  // APB cycles a transfer may wait
  localparam int unsigned MAX_HUNG = 3;  // transfers that gave up before the rest are skipped
  localparam int unsigned TAIL_CYCLES = 64;  // APB cycles checked after the last transfer
  localparam int unsigned MIN_BOTH_LOW = 4;  // slower-clock cycles (integration, Reset)
  localparam int unsigned CORE_ALIVE_EDGES = 5;  // APB edges (integration guide, Reset)

  // ------------------------------------------------------------ expected values
  // Register chapter, Fields: CFG0 slots [7:0], lanes [15:8], banks [23:16], queue
  // [31:24]; CFG1 scratchpad KiB [15:0], accumulator KiB [23:16], AXI bytes [31:24].
  localparam logic [31:0] CFG0_VISION = {8'd16, 8'd16, 8'd16, 8'd32};
  localparam logic [31:0] CFG0_SENSOR = {8'd4, 8'd4, 8'd4, 8'd4};
  localparam logic [31:0] CFG1_VISION = {8'd32, 8'd64, 16'd1024};
  localparam logic [31:0] CFG1_SENSOR = {8'd8, 8'd4, 16'd32};
  localparam logic [31:0] CFG0_EXP = (CONFIG == 0) ? CFG0_VISION : CFG0_SENSOR;
  localparam logic [31:0] CFG1_EXP = (CONFIG == 0) ? CFG1_VISION : CFG1_SENSOR;

  real                       apb_mhz;
  int unsigned               core_rst;
  int unsigned               apb_rst;
  real                       core_half;
  real                       apb_half;
  real                       t_core_rel;
  real                       t_apb_rel;
  real                       t_check;

  // ------------------------------------------------------------ DUT
  logic                      clk;
  logic                      pclk;
  logic                      rst_n;
  logic                      presetn;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic        [     AW-1:0] paddr;
  logic        [     DW-1:0] pwdata;
  logic        [     SW-1:0] pstrb;
  wire         [     DW-1:0] prdata;
  wire                       pready;
  wire                       pslverr;
  wire         [  CSR_W-1:0] csr;
  wire         [PULSE_W-1:0] csr_pulse;
  wire                       irq_done;
  wire                       irq_ce;
  wire                       irq_fatal;

  ri_ras_top u_dut (
      .i_pclk     (pclk),
      .i_presetn  (presetn),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .i_pstrb    (pstrb),
      .i_pprot    ({PW{1'b0}}),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_test_en  (1'b0),
      .o_csr      (csr),
      .o_csr_pulse(csr_pulse),
      .i_cp_sts   ({STS_W{1'b0}}),
      .i_cp_evt   ({EVT_W{1'b0}}),
      .i_err      ({ERR_W{1'b0}}),
      .i_ce_spm   (1'b0),
      .i_ce_acc   (1'b0),
      .i_inj_done ({INJ_W{1'b0}}),
      .i_err_lost ({LOST_W{1'b0}}),
      .o_irq_done (irq_done),
      .o_irq_ce   (irq_ce),
      .o_irq_fatal(irq_fatal)
  );

  // ------------------------------------------------------------ unknown-value checks
  localparam int unsigned NCHK = 8;
  localparam int unsigned C_CSR = 5;
  localparam int unsigned C_PULSE = 6;
  localparam int unsigned C_PRDATA = 7;
  string name[NCHK] = '{
      "o_pready",
      "o_pslverr",
      "o_irq_done",
      "o_irq_ce",
      "o_irq_fatal",
      "o_csr",
      "o_csr_pulse",
      "o_prdata (o_pready not 0 in an access phase)"
  };
  int unsigned n_unknown[NCHK];
  realtime first_time[NCHK];
  logic [CSR_W-1:0] csr_xbits;  // o_csr bits seen unknown
  logic [PULSE_W-1:0] pulse_xbits;
  logic [DW-1:0] prdata_xbits;
  logic check_on;
  int unsigned n_samples;
  int unsigned n_errors;  // wrong reads, transfers that did not complete
  int unsigned n_retries;  // ID reads retried after the core reset release
  int unsigned n_hung;  // transfers that gave up waiting for PREADY
  int unsigned n_skipped;  // transfers not run after MAX_HUNG hung ones
  int unsigned pclk_after_core_rel;  // APB rising edges since i_rst_n rose

  always @(posedge pclk) begin
    if (rst_n === 1'b1) pclk_after_core_rel++;
  end

  task automatic note(input int unsigned i, input logic bad);
    if (bad) begin
      if (n_unknown[i] == 0) begin
        first_time[i] = $realtime;
        $display("ri_ras_xreset_tb: %s unknown at %0.1f ps", name[i], $realtime);
      end
      n_unknown[i]++;
    end
  endtask

  // Every edge of either clock (coincident edges are one sample).
  always @(clk or pclk) begin
    if (check_on) begin
      #(SAMPLE_PS);
      n_samples++;
      note(0, $isunknown(pready));
      note(1, $isunknown(pslverr));
      note(2, $isunknown(irq_done));
      note(3, $isunknown(irq_ce));
      note(4, $isunknown(irq_fatal));
      note(C_CSR, $isunknown(csr));
      note(C_PULSE, $isunknown(csr_pulse));
      note(C_PRDATA, psel && penable && (pready !== 1'b0) && $isunknown(prdata));
      for (int unsigned b = 0; b < CSR_W; b++) csr_xbits[b] |= $isunknown(csr[b]);
      for (int unsigned b = 0; b < PULSE_W; b++) pulse_xbits[b] |= $isunknown(csr_pulse[b]);
      if (psel && penable && (pready !== 1'b0)) begin
        for (int unsigned b = 0; b < DW; b++) prdata_xbits[b] |= $isunknown(prdata[b]);
      end
    end
  end

  // ------------------------------------------------------------ APB manager
  // One transfer: setup, access, wait for PREADY (sampled at the falling edge before the
  // rising edge that completes the transfer). Gives up after XFER_TIMEOUT APB cycles; after
  // MAX_HUNG transfers that gave up, the remaining ones are not run (skipped), so that a
  // failing netlist ends soon.
  task automatic apb_xfer(input logic write, input logic [AW-1:0] addr, input logic [DW-1:0] wdata,
                          input logic [SW-1:0] strb, output logic [DW-1:0] rdata, output logic err,
                          output bit done, output bit skipped, output int unsigned setup_edge);
    done       = 1'b0;
    skipped    = (n_hung >= MAX_HUNG);
    rdata      = 'x;
    err        = 1'bx;
    setup_edge = 0;
    if (skipped) return;
    @(posedge pclk);
    #(DRIVE_PS);
    setup_edge = pclk_after_core_rel + 1;
    psel       = 1'b1;
    penable    = 1'b0;
    pwrite     = write;
    paddr      = addr;
    pwdata     = write ? wdata : '0;
    pstrb      = write ? strb : '0;
    @(posedge pclk);
    #(DRIVE_PS);
    penable = 1'b1;
    for (int unsigned n = 0; n < XFER_TIMEOUT && !done; n++) begin
      @(negedge pclk);
      if (pready === 1'b1) begin
        rdata = prdata;
        err   = pslverr;
        done  = 1'b1;
      end
      @(posedge pclk);
    end
    #(DRIVE_PS);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    if (!done) n_hung++;
  endtask

  task automatic fail_xfer(input string what);
    $display("ri_ras_xreset_tb: ERROR %s at %0.1f ps", what, $realtime);
    n_errors++;
  endtask

  // A transfer with no result: it hung (reported), or it was not run after MAX_HUNG hung
  // ones (counted, reported in the summary).
  task automatic no_result(input string what, input bit skipped);
    if (skipped) begin
      n_skipped++;
      n_errors++;
    end else begin
      fail_xfer($sformatf("%s: no PREADY in %0d APB cycles", what, XFER_TIMEOUT));
    end
  endtask

  // A read with its expected data and PSLVERR (a failed read returns zero).
  task automatic rd(input string reg_name, input logic [AW-1:0] addr, input logic [DW-1:0] exp,
                    input logic exp_err);
    logic        [DW-1:0] rdata;
    logic                 err;
    bit                   done;
    bit                   skipped;
    int unsigned          setup_edge;
    string                what;
    apb_xfer(1'b0, addr, '0, '0, rdata, err, done, skipped, setup_edge);
    // Integration guide, Reset: a transfer that starts within the release of the core
    // reset as an APB-domain level (four to five APB edges after i_rst_n rises) may still
    // get PSLVERR with read data zero; software retries the ID read. Only an ID read
    // started in that window is retried, so the allowance cannot hide a later error.
    while (done && addr == REG_ID && err === 1'b1 && rdata === '0 &&
           setup_edge <= CORE_ALIVE_EDGES) begin
      $display("ri_ras_xreset_tb: read  ID PSLVERR, started %0d APB edges after the core %s",
               setup_edge, "reset release: retried");
      n_retries++;
      apb_xfer(1'b0, addr, '0, '0, rdata, err, done, skipped, setup_edge);
    end
    what = $sformatf("read %s (0x%03h)", reg_name, addr);
    if (!done) begin
      no_result(what, skipped);
    end else if (rdata !== exp || err !== exp_err) begin
      fail_xfer($sformatf(
                "%s: 0x%08h PSLVERR %b, expected 0x%08h PSLVERR %b", what, rdata, err, exp, exp_err
                ));
    end else begin
      $display("ri_ras_xreset_tb: read  %-13s 0x%03h = 0x%08h PSLVERR %b", reg_name, addr, rdata,
               err);
    end
  endtask

  // A write with its expected PSLVERR (read data is not specified for a write).
  task automatic wr(input string reg_name, input logic [AW-1:0] addr, input logic [DW-1:0] wdata,
                    input logic [SW-1:0] strb, input logic exp_err);
    logic        [DW-1:0] rdata;
    logic                 err;
    bit                   done;
    bit                   skipped;
    int unsigned          setup_edge;
    string                what;
    apb_xfer(1'b1, addr, wdata, strb, rdata, err, done, skipped, setup_edge);
    what = $sformatf("write %s (0x%03h)", reg_name, addr);
    if (!done) begin
      no_result(what, skipped);
    end else if (err !== exp_err) begin
      fail_xfer($sformatf("%s: PSLVERR %b, expected %b", what, err, exp_err));
    end else begin
      $display("ri_ras_xreset_tb: write %-13s 0x%03h = 0x%08h strobes %b PSLVERR %b", reg_name,
               addr, wdata, strb, err);
    end
  endtask

  // ------------------------------------------------------------ clocks and resets
  initial begin
    apb_mhz  = 300.0;
    core_rst = 11;
    apb_rst  = 14;
    void'($value$plusargs("APB_MHZ=%f", apb_mhz));
    void'($value$plusargs("CORE_RST=%d", core_rst));
    void'($value$plusargs("APB_RST=%d", apb_rst));
    core_half           = 1.0e6 / (2.0 * CORE_MHZ);
    apb_half            = 1.0e6 / (2.0 * apb_mhz);
    t_core_rel          = CLK_START_PS + 2.0 * core_half * core_rst + DRIVE_PS;
    t_apb_rel           = CLK_START_PS + 2.0 * apb_half * apb_rst + DRIVE_PS;
    clk                 = 1'b0;
    pclk                = 1'b0;
    rst_n               = 1'bx;
    presetn             = 1'bx;
    psel                = 1'b0;
    penable             = 1'b0;
    pwrite              = 1'b0;
    paddr               = '0;
    pwdata              = '0;
    pstrb               = '0;
    check_on            = 1'b0;
    n_samples           = 0;
    n_errors            = 0;
    n_retries           = 0;
    n_hung              = 0;
    n_skipped           = 0;
    pclk_after_core_rel = 0;
    csr_xbits           = '0;
    pulse_xbits         = '0;
    prdata_xbits        = '0;
    foreach (n_unknown[i]) n_unknown[i] = 0;
    fork
      begin
        #(CLK_START_PS);
        forever begin
          clk = 1'b1;
          #(core_half);
          clk = 1'b0;
          #(core_half);
        end
      end
      begin
        #(CLK_START_PS);
        forever begin
          pclk = 1'b1;
          #(apb_half);
          pclk = 1'b0;
          #(apb_half);
        end
      end
      begin
        #(RST_LOW_PS);
        rst_n   = 1'b0;
        presetn = 1'b0;
      end
      begin
        #(t_core_rel);
        rst_n = 1'b1;
      end
      begin
        #(t_apb_rel);
        presetn = 1'b1;
      end
    join_none
  end

  // ------------------------------------------------------------ test
  initial begin
    real               both_low;
    int unsigned       n_bad;
    logic        [2:0] irqs;
    #(0.5);
    both_low = ((t_core_rel < t_apb_rel) ? t_core_rel : t_apb_rel) - RST_LOW_PS;
    $display("ri_ras_xreset_tb: CONFIG=%0d, core %0.0f MHz, APB %0.0f MHz, i_rst_n released at",
             CONFIG, CORE_MHZ, apb_mhz);
    $display("ri_ras_xreset_tb: %0.1f ps, i_presetn at %0.1f ps, both low for %0.2f APB cycles",
             t_core_rel, t_apb_rel, both_low / (2.0 * apb_half));
    if (CONFIG > 1) $fatal(1, "ri_ras_xreset_tb: CONFIG must be 0 or 1");
    if (both_low < MIN_BOTH_LOW * 2.0 * ((apb_half > core_half) ? apb_half : core_half)) begin
      $display("RESULT: FAIL resets low together for fewer than %0d slower-clock cycles",
               MIN_BOTH_LOW);
      $fatal(1, "ri_ras_xreset_tb: stimulus outside the integration guide's power-up rule");
    end
    // checks from the first clock edge after the last release
    t_check = (t_core_rel > t_apb_rel) ? t_core_rel : t_apb_rel;
    #(t_check - $realtime);
    check_on = 1'b1;

    // identification and configuration (register chapter; ri_reg_pkg)
    rd("ID", REG_ID, ID_VALUE, 1'b0);
    rd("CFG0", REG_CFG0, CFG0_EXP, 1'b0);
    rd("CFG1", REG_CFG1, CFG1_EXP, 1'b0);
    // reset values (register chapter, Register map); idle inputs: no event, consumer 0
    rd("CTRL", REG_CTRL, 32'h0, 1'b0);
    rd("RING_SIZE", REG_RING_SIZE, 32'h4, 1'b0);
    rd("RING_CONS", REG_RING_CONS, 32'h0, 1'b0);
    rd("IRQ_STATUS", REG_IRQ_STATUS, 32'h0, 1'b0);
    rd("IRQ_ENABLE", REG_IRQ_ENABLE, 32'h0, 1'b0);
    rd("CE_THRESH", REG_CE_THRESH, 32'h1, 1'b0);
    rd("WDOG_RD", REG_WDOG_RD, 32'h1000, 1'b0);
    rd("WDOG_WR", REG_WDOG_WR, 32'h1000, 1'b0);
    rd("DRAIN_LIMIT", REG_DRAIN_LIMIT, 32'h1_0000, 1'b0);
    rd("SCRUB_INTV", REG_SCRUB_INTV, 32'h400, 1'b0);
    rd("STARVE_LIMIT", REG_STARVE_LIMIT, 32'h10, 1'b0);
    rd("PERF_CYC_LO", REG_PERF_CYC_LO, 32'h0, 1'b0);  // CTRL.ENABLE never set
    // RW registers written and read back: reserved bits read zero, alignment bits zero,
    // only the bytes with their strobe set change
    wr("SCRUB_INTV", REG_SCRUB_INTV, 32'hFFAB_CDEF, 4'hF, 1'b0);
    rd("SCRUB_INTV", REG_SCRUB_INTV, 32'h00AB_CDEF, 1'b0);
    wr("RING_BASE_LO", REG_RING_BASE_LO, 32'hFFFF_FFFF, 4'hF, 1'b0);
    rd("RING_BASE_LO", REG_RING_BASE_LO, 32'hFFFF_FFC0, 1'b0);
    wr("RING_BASE_HI", REG_RING_BASE_HI, 32'h1234_56A5, 4'hF, 1'b0);
    rd("RING_BASE_HI", REG_RING_BASE_HI, 32'h0000_00A5, 1'b0);
    wr("WDOG_RD", REG_WDOG_RD, 32'hA5A5_A5A5, 4'b0101, 1'b0);
    rd("WDOG_RD", REG_WDOG_RD, 32'h00A5_10A5, 1'b0);
    rd("WDOG_WR", REG_WDOG_WR, 32'h1000, 1'b0);
    wr("CTRL", REG_CTRL, 32'h0000_0002, 4'hF, 1'b0);  // STOP_ON_ERR
    rd("CTRL", REG_CTRL, 32'h0000_0002, 1'b0);
    wr("IRQ_ENABLE", REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF, 1'b0);
    rd("IRQ_ENABLE", REG_IRQ_ENABLE, 32'h0000_000F, 1'b0);
    // WO reads zero without an error
    rd("ERR_CLEAR", REG_ERR_CLEAR, 32'h0, 1'b0);
    // refused accesses: PSLVERR, read data zero, nothing changes (register chapter,
    // Access rules)
    rd("unmapped", 12'h00C, 32'h0, 1'b1);
    rd("unaligned", REG_RING_BASE_LO + 12'h1, 32'h0, 1'b1);
    rd("unmapped", 12'hFFC, 32'h0, 1'b1);
    wr("unmapped", 12'h0E0, 32'hFFFF_FFFF, 4'hF, 1'b1);
    wr("unaligned", REG_SCRUB_INTV + 12'h2, 32'h0000_0000, 4'hF, 1'b1);
    wr("ID (RO)", REG_ID, 32'h0000_0000, 4'hF, 1'b1);
    rd("ID", REG_ID, ID_VALUE, 1'b0);
    rd("SCRUB_INTV", REG_SCRUB_INTV, 32'h00AB_CDEF, 1'b0);

    repeat (TAIL_CYCLES) @(posedge pclk);
    // IRQ_STATUS is zero (no event input), so every interrupt output is low
    irqs = {irq_done, irq_ce, irq_fatal};
    if (irqs !== 3'b000) fail_xfer($sformatf("interrupt outputs %b, expected 000", irqs));
    check_on = 1'b0;
    #(2.0 * SAMPLE_PS);

    n_bad = 0;
    for (int unsigned i = 0; i < NCHK; i++) begin
      if (n_unknown[i] != 0) begin
        $display("ri_ras_xreset_tb: %s unknown from %0.1f ps in %0d of %0d samples", name[i],
                 first_time[i], n_unknown[i], n_samples);
        n_bad++;
      end
    end
    if (n_unknown[C_CSR] != 0) begin
      $display("ri_ras_xreset_tb: o_csr bits seen unknown: %0d of %0d, mask %h",
               $countones(csr_xbits), CSR_W, csr_xbits);
    end
    if (n_unknown[C_PULSE] != 0)
      $display("ri_ras_xreset_tb: o_csr_pulse bits unknown: %b", pulse_xbits);
    if (n_unknown[C_PRDATA] != 0) begin
      $display("ri_ras_xreset_tb: o_prdata bits unknown: %h", prdata_xbits);
    end
    $display("ri_ras_xreset_tb: %0d samples from %0.1f ps to %0.1f ps, %0d ID reads retried",
             n_samples, t_check, $realtime, n_retries);
    if (n_skipped != 0) begin
      $display("ri_ras_xreset_tb: ERROR %0d transfers not run after %0d hung", n_skipped, MAX_HUNG);
    end
    if (n_samples == 0) begin
      $display("RESULT: FAIL nothing was checked");
      $fatal(1, "ri_ras_xreset_tb: no sample");
    end
    if (n_bad != 0 || n_errors != 0) begin
      $display("RESULT: FAIL %0d of %0d outputs unknown, %0d errors (reads, transfers, %s)", n_bad,
               NCHK, n_errors, "interrupt outputs");
      $fatal(1, "ri_ras_xreset_tb: unknown control output or wrong transfer");
    end
    $display("RESULT: PASS");
    $finish(0);
  end

endmodule
