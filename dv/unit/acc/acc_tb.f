// Accumulator unit test: packages, common cells, the accumulator, the testbench.
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/acc/acc.f
+incdir+dv/unit/acc
dv/unit/acc/ri_tb_acc_cfg_pkg.sv
dv/unit/acc/ri_tb_acc_if.sv
dv/unit/acc/ri_tb_acc_pkg.sv
dv/unit/acc/ri_tb_acc.sv
dv/unit/fp/ri_tb_fp_ref.c
dv/unit/acc/ri_tb_acc_smul_ref.c
dv/unit/fp8/ri_tb_fp8_ref.c
