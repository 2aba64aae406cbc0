// Weight stream decoder unit test: packages, common cells, the decoder, the testbench.
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/wsd/wsd.f
+incdir+dv/unit/wsd
dv/unit/wsd/ri_tb_wsd_pkg.sv
dv/unit/wsd/ri_tb_wsd.sv
