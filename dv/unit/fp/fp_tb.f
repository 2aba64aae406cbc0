// Floating-point common-cell bench: the cells under test, the bench and its C reference.
rtl/common/ri_lzc.sv
rtl/common/ri_fp32_add.sv
rtl/common/ri_bf16_mul.sv
rtl/common/ri_fp32_mul_rnd.sv
rtl/common/ri_fp32_mul.sv
rtl/common/ri_fp_cvt_i2f.sv
rtl/common/ri_fp_cvt_f2i.sv
rtl/common/ri_fp_cvt_f2bf.sv
dv/unit/fp/ri_tb_fp.sv
dv/unit/fp/ri_tb_fp_ref.c
