// Scratchpad unit test: packages, common cells, the scratchpad, the testbench.
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/spm/spm.f
+incdir+dv/unit/spm
dv/unit/spm/ri_tb_spm.sv
