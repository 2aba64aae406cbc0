// Outstanding-read proof harness in simulation: packages, common cells, the AXI read
// half, harness, driver.
rtl/pkg/ri_cfg_pkg.sv
rtl/pkg/ri_pkg.sv
rtl/dma/ri_dma_pkg.sv
rtl/common/ri_rr_arb.sv
rtl/common/ri_fifo.sv
rtl/dma/ri_dma_axi_rd.sv
dv/formal/ri_fv_dma_rd_ost.sv
dv/formal/ri_fv_dma_rd_ost_tb.sv
