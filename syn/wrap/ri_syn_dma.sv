// ri_syn_dma: synthesis wrapper of ri_dma_top (DMA and AXI manager) for the unit-by-unit ASAP7
// synthesis and timing runs of syn/run_synth.sh. CONFIG selects the shipped
// configuration (ri_cfg_pkg::CONFIG_VISION or CONFIG_SENSOR); the ports are those of
// ri_dma_top with the same names and widths, so syn/ri_unit.sdc applies unchanged.
// No logic of its own: latency and handshakes are those of ri_dma_top.
module ri_syn_dma
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t CFG = cfg_select(CONFIG),
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NBY = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA = spm_waddr_w(CFG)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  csr_t                     i_csr,
    // DMA load task port and store task port from the command processor
    input  logic                     i_ld_task_valid,
    output logic                     o_ld_task_ready,
    input  dma_task_t                i_ld_task,
    output logic                     o_ld_done,
    output dma_done_t                o_ld_result,
    input  logic                     i_st_task_valid,
    output logic                     o_st_task_ready,
    input  dma_task_t                i_st_task,
    output logic                     o_st_done,
    output dma_done_t                o_st_result,
    input  logic                     i_abort,
    output logic                     o_idle,
    // descriptor fetch read client
    input  logic                     i_fetch_ar_valid,
    output logic                     o_fetch_ar_ready,
    input  logic      [  AXI_AW-1:0] i_fetch_ar_addr,
    input  logic      [AXI_LENW-1:0] i_fetch_ar_len,
    output logic                     o_fetch_r_valid,
    input  logic                     i_fetch_r_ready,
    output logic      [      WB-1:0] o_fetch_r_data,
    output logic      [    NSUB-1:0] o_fetch_r_poison,
    output logic      [         1:0] o_fetch_r_resp,
    output logic                     o_fetch_r_last,
    // completion record write client
    input  logic                     i_cpl_aw_valid,
    output logic                     o_cpl_aw_ready,
    input  logic      [  AXI_AW-1:0] i_cpl_aw_addr,
    input  logic      [AXI_LENW-1:0] i_cpl_aw_len,
    input  logic                     i_cpl_w_valid,
    output logic                     o_cpl_w_ready,
    input  logic      [      WB-1:0] i_cpl_w_data,
    input  logic      [     NBY-1:0] i_cpl_w_strb,
    input  logic                     i_cpl_w_last,
    output logic                     o_cpl_b_valid,
    input  logic                     i_cpl_b_ready,
    output logic      [         1:0] o_cpl_b_resp,
    // scratchpad read port (store) and write port (load)
    output logic                     o_spm_rd_valid,
    input  logic                     i_spm_rd_ready,
    output logic      [      WA-1:0] o_spm_rd_addr,
    input  logic                     i_spm_rd_rsp_valid,
    input  logic      [      WB-1:0] i_spm_rd_rsp_data,
    input  logic      [    NSUB-1:0] i_spm_rd_rsp_poison,
    output logic                     o_spm_wr_valid,
    input  logic                     i_spm_wr_ready,
    output logic      [      WA-1:0] o_spm_wr_addr,
    output logic      [      WB-1:0] o_spm_wr_data,
    output logic      [     NBY-1:0] o_spm_wr_strb,
    output logic      [    NSUB-1:0] o_spm_wr_poison,
    // AXI4 manager with AXI5 poison
    output logic                     o_axi_awvalid,
    input  logic                     i_axi_awready,
    output logic      [ AXI_IDW-1:0] o_axi_awid,
    output logic      [  AXI_AW-1:0] o_axi_awaddr,
    output logic      [AXI_LENW-1:0] o_axi_awlen,
    output logic      [         2:0] o_axi_awsize,
    output logic      [         1:0] o_axi_awburst,
    output logic      [         3:0] o_axi_awcache,
    output logic      [         2:0] o_axi_awprot,
    output logic                     o_axi_wvalid,
    input  logic                     i_axi_wready,
    output logic      [      WB-1:0] o_axi_wdata,
    output logic      [     NBY-1:0] o_axi_wstrb,
    output logic                     o_axi_wlast,
    output logic      [    NSUB-1:0] o_axi_wpoison,
    input  logic                     i_axi_bvalid,
    output logic                     o_axi_bready,
    input  logic      [ AXI_IDW-1:0] i_axi_bid,
    input  logic      [         1:0] i_axi_bresp,
    output logic                     o_axi_arvalid,
    input  logic                     i_axi_arready,
    output logic      [ AXI_IDW-1:0] o_axi_arid,
    output logic      [  AXI_AW-1:0] o_axi_araddr,
    output logic      [AXI_LENW-1:0] o_axi_arlen,
    output logic      [         2:0] o_axi_arsize,
    output logic      [         1:0] o_axi_arburst,
    output logic      [         3:0] o_axi_arcache,
    output logic      [         2:0] o_axi_arprot,
    input  logic                     i_axi_rvalid,
    output logic                     o_axi_rready,
    input  logic      [ AXI_IDW-1:0] i_axi_rid,
    input  logic      [      WB-1:0] i_axi_rdata,
    input  logic      [         1:0] i_axi_rresp,
    input  logic                     i_axi_rlast,
    input  logic      [    NSUB-1:0] i_axi_rpoison,
    // reliability
    output err_evt_t                 o_err,
    output logic                     o_err_lost,           // a report was dropped (pulse)
    output logic                     o_hung,
    output logic                     o_inj_done
);

  ri_dma_top #(.CFG(CFG)) u_unit (.*);

endmodule
