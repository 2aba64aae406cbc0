rtl/common/ri_secded_pkg.sv
rtl/common/ri_sync.sv
rtl/common/ri_reset_sync.sv
rtl/common/ri_reset_cross.sv
rtl/common/ri_hs_cdc.sv
rtl/common/ri_fifo.sv
rtl/common/ri_reg_slice.sv
rtl/common/ri_req_reg.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_256x34.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/ri_ram_1p.sv
rtl/common/ri_ram_1r1w.sv
rtl/common/ri_clk_gate.sv
rtl/common/ri_secded_enc.sv
rtl/common/ri_secded_dec.sv
rtl/common/ri_parity.sv
rtl/common/ri_rr_arb.sv
rtl/common/ri_popcount.sv
rtl/common/ri_lzc.sv
rtl/common/ri_bf16_mul.sv
rtl/common/ri_fp32_add.sv
rtl/common/ri_fp32_mul_rnd.sv
rtl/common/ri_fp32_mul.sv
rtl/common/ri_fp_cvt_i2f.sv
rtl/common/ri_fp_cvt_f2i.sv
rtl/common/ri_fp_cvt_f2bf.sv
rtl/common/ri_fifo_inj.sv
rtl/common/ri_fp8_dec.sv
rtl/common/ri_fp8_mul.sv
rtl/common/ri_fp_cvt_f2f8.sv
