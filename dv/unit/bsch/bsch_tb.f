// Bitmap scheduler unit test: packages, common cells, the scheduler, the testbench.
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/bsch/bsch.f
+incdir+dv/unit/bsch
dv/unit/bsch/ri_tb_bsch_pkg.sv
dv/unit/bsch/ri_tb_bsch.sv
