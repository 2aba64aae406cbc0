rtl/dma/ri_dma_pkg.sv
rtl/dma/ri_dma_rowgen.sv
rtl/dma/ri_dma_burst_split.sv
rtl/dma/ri_dma_realign.sv
rtl/dma/ri_dma_jobq.sv
rtl/dma/ri_dma_rob.sv
rtl/dma/ri_dma_ld_path.sv
rtl/dma/ri_dma_st_path.sv
rtl/dma/ri_dma_axi_rd.sv
rtl/dma/ri_dma_axi_wr.sv
rtl/dma/ri_dma_wdog.sv
rtl/dma/ri_dma_task_ctl.sv
rtl/dma/ri_dma_err.sv
rtl/dma/ri_dma_creq.sv
rtl/dma/ri_dma_inj.sv
rtl/dma/ri_dma_route.sv
rtl/dma/ri_dma_ras.sv
rtl/dma/ri_dma_top.sv
