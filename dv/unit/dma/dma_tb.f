// DMA unit test: packages, common cells, the DMA engine, the testbench.
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/dma/dma.f
+incdir+dv/unit/dma
dv/unit/dma/ri_tb_dma.sv
