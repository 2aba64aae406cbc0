// Lane multiplier unit bench: packages, common cells, the post-processor, the bench.
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/vpp/vpp.f
dv/unit/vpp/ri_tb_vpp_mul.sv
