// ri_npu_top (gate-level shell): stands in for the RTL top level when the top-level
// testbench (dv/tb) runs on the Sensor-hub synthesized netlist. It has the RTL top's name,
// CONFIG parameter and ports, so ri_tb_top instances it unchanged, and holds nothing but
// the netlist (module ri_gls_net: the netlist's ri_npu_top, renamed by syn/run_gls.sh)
// and read-only copies of the internal nets that ri_tb_top and the test classes of
// dv/tests read by hierarchical name. Each copy is a net of the netlist: a port of a unit
// instance (the units keep their ports through synthesis), the output of the unit that
// drives a probed input, or a net of the glue netlist. Two probes have no net in the
// netlist and are left undriven: the scrubber's request handshake and the weight
// decoder's tile-cut strobe; the tests that read them (err_race_scrub, err_race_count)
// cannot run on the netlist.
// No logic: latency and handshakes are those of the netlist.
module ri_npu_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t        CFG    = cfg_select(CONFIG),
    localparam int unsigned WB     = CFG.WORD_BITS,
    localparam int unsigned NBY    = WB / 8,
    localparam int unsigned NSUB   = WB / SUB_BITS
) (
    // core clock, reset and test
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_test_en,
    // APB4 subordinate, own clock and reset
    input  logic                i_pclk,
    input  logic                i_presetn,
    input  logic                i_psel,
    input  logic                i_penable,
    input  logic                i_pwrite,
    input  logic [        11:0] i_paddr,
    input  logic [        31:0] i_pwdata,
    input  logic [         3:0] i_pstrb,
    input  logic [         2:0] i_pprot,
    output logic [        31:0] o_prdata,
    output logic                o_pready,
    output logic                o_pslverr,
    // AXI4 manager (core clock) with AXI5 poison
    output logic                o_axi_awvalid,
    input  logic                i_axi_awready,
    output logic [ AXI_IDW-1:0] o_axi_awid,
    output logic [  AXI_AW-1:0] o_axi_awaddr,
    output logic [AXI_LENW-1:0] o_axi_awlen,
    output logic [         2:0] o_axi_awsize,
    output logic [         1:0] o_axi_awburst,
    output logic [         3:0] o_axi_awcache,
    output logic [         2:0] o_axi_awprot,
    output logic                o_axi_wvalid,
    input  logic                i_axi_wready,
    output logic [      WB-1:0] o_axi_wdata,
    output logic [     NBY-1:0] o_axi_wstrb,
    output logic                o_axi_wlast,
    output logic [    NSUB-1:0] o_axi_wpoison,
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,
    input  logic [ AXI_IDW-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,
    output logic                o_axi_arvalid,
    input  logic                i_axi_arready,
    output logic [ AXI_IDW-1:0] o_axi_arid,
    output logic [  AXI_AW-1:0] o_axi_araddr,
    output logic [AXI_LENW-1:0] o_axi_arlen,
    output logic [         2:0] o_axi_arsize,
    output logic [         1:0] o_axi_arburst,
    output logic [         3:0] o_axi_arcache,
    output logic [         2:0] o_axi_arprot,
    input  logic                i_axi_rvalid,
    output logic                o_axi_rready,
    input  logic [ AXI_IDW-1:0] i_axi_rid,
    input  logic [      WB-1:0] i_axi_rdata,
    input  logic [         1:0] i_axi_rresp,
    input  logic                i_axi_rlast,
    input  logic [    NSUB-1:0] i_axi_rpoison,
    // level interrupts (core clock)
    output logic                o_irq_done,
    output logic                o_irq_ce,
    output logic                o_irq_fatal
);

  localparam int unsigned WA = spm_waddr_w(CFG);
  localparam int unsigned P = SPM_PORTS;

  // The netlist, ports connected by name (the same names and widths as this module's).
  ri_gls_net u_net (.*);

  // ------------------------------------------------------------ probed nets
  err_evt_t   [ERR_IN-1:0]                 unit_err;
  logic                                    flush;
  logic                                    dma_abort;
  logic                                    dma_idle;
  logic       [P-1:0]                      spm_req_valid;
  logic       [P-1:0]                      spm_req_ready;
  logic       [P-1:0]           [WA-1:0]   spm_req_addr;
  logic       [P-1:0]           [NBY-1:0]  spm_req_wstrb;
  logic       [P-1:0]           [NSUB-1:0] spm_req_wpoison;
  logic       [P-1:0]                      spm_rsp_valid;
  logic       [P-1:0]           [NSUB-1:0] spm_rsp_poison;
  logic       [CFG.WSD_TPC-1:0]            tile_valid;
  tile_t      [CFG.WSD_TPC-1:0]            tile;
  logic                                    tile_ready;
  logic                                    mac_valid;
  csr_pulse_t                              csr_pulse;
  cp_sts_t                                 cp_sts;
  logic                                    accg_valid;
  grp_t                                    accg_grp;
  logic       [CFG.NUM_SLOTS-1:0]          accg_slot_valid;

  // Probes read inside the units that Verilator builds with the bench (ras, spm, bsch) or
  // on the glue's own nets: syn/run_gls.sh builds the other units as separate libraries,
  // into which no hierarchical name reaches.
  assign unit_err      = u_net.u_ras.i_err;
  assign flush         = u_net.flush;
  assign dma_abort     = u_net.dma_abort;
  assign dma_idle      = u_net.dma_idle;
  assign spm_req_valid = u_net.u_spm.i_req_valid;
  assign spm_req_ready = u_net.u_spm.o_req_ready;
  assign spm_req_addr  = u_net.u_spm.i_req_addr;
  assign spm_req_wstrb = u_net.u_spm.i_req_wstrb;
  assign spm_req_wpoison = u_net.u_spm.i_req_wpoison;
  assign spm_rsp_valid = u_net.u_spm.o_rsp_valid;
  assign spm_rsp_poison = u_net.u_spm.o_rsp_poison;
  assign tile_valid    = u_net.u_bsch.i_tile_valid;
  assign tile          = u_net.u_bsch.i_tile;
  assign tile_ready    = u_net.u_bsch.o_tile_ready;
  assign mac_valid     = u_net.u_bsch.o_mac_valid;
  assign csr_pulse     = u_net.u_ras.o_csr_pulse;
  assign cp_sts        = u_net.u_ras.i_cp_sts;
  // the scheduler's group stream to the accumulator (probed by the INT4 tests)
  assign accg_valid      = u_net.u_bsch.o_acc_valid;
  assign accg_grp        = u_net.u_bsch.o_acc_grp;
  assign accg_slot_valid = u_net.u_bsch.o_acc_slot_valid;

  // The scrubber's request handshake inside the scratchpad (probed by err_race_scrub):
  // the grant (an arbiter output in the RTL) and most address bits have no net of their
  // own in the netlist, so the three nets are left undriven and that test cannot run here.
  if (1) begin : u_spm
    logic          scrub_valid;
    logic          scrub_ready;
    logic [WA-1:0] scrub_addr;
  end

  // The accumulator's group inputs, as the scheduler drives them.
  if (1) begin : u_acc
    logic                                i_grp_valid;
    grp_t                                i_grp;
    logic     [CFG.NUM_SLOTS-1:0]        i_slot_valid;
    logic     [CFG.NUM_SLOTS-1:0][  1:0] i_row;
    assign i_grp_valid  = u_net.u_bsch.o_acc_valid;
    assign i_grp        = u_net.u_bsch.o_acc_grp;
    assign i_slot_valid = u_net.u_bsch.o_acc_slot_valid;
    assign i_row        = u_net.u_bsch.o_acc_row;
  end

  // The weight decoder's tile-cut strobe (u_wsd.u_tdec.fire in the RTL, probed by
  // err_race_count) has no net in the netlist and is left undriven: that test cannot run
  // here.
  if (1) begin : u_wsd
    if (1) begin : u_tdec
      logic fire;
    end
  end

  // ------------------------------------------------------------ elaboration checks
  if (CONFIG != CONFIG_SENSOR) begin : g_bad_cfg
    $error("ri_npu_top (gate-level shell): the netlist is Sensor-hub, CONFIG %0d", CONFIG);
  end

endmodule
