// Pooling reader unit bench: packages, common cells, the post-processor, the bench and the
// floating-point bench's C reference (fadd, bf2f).
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/vpp/vpp.f
dv/unit/vpp/ri_tb_vpp_pool.sv
dv/unit/fp/ri_tb_fp_ref.c
