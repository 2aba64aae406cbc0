// Outstanding-write proof harness in simulation: packages, common cells, the AXI write
// half, harness, driver.
rtl/pkg/ri_cfg_pkg.sv
rtl/pkg/ri_pkg.sv
rtl/dma/ri_dma_pkg.sv
rtl/common/ri_rr_arb.sv
rtl/common/ri_fifo.sv
rtl/dma/ri_dma_axi_wr.sv
dv/formal/ri_fv_dma_wr_ost.sv
dv/formal/ri_fv_dma_wr_ost_tb.sv
