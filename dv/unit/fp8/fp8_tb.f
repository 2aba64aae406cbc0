// FP8 common-cell bench: the cells under test, the model's FP8 functions, the bench and
// its C reference.
+incdir+dv/model
rtl/common/ri_bf16_mul.sv
rtl/common/ri_fp8_dec.sv
rtl/common/ri_fp8_mul.sv
rtl/common/ri_fp_cvt_f2f8.sv
dv/unit/fp8/ri_tb_fp8_pkg.sv
dv/unit/fp8/ri_tb_fp8.sv
dv/unit/fp8/ri_tb_fp8_ref.c
