// Common-cell unit tests: packages, the common cells, then the test modules.
rtl/pkg/ri_cfg_pkg.sv
rtl/pkg/ri_pkg.sv
-f rtl/common/common.f
dv/unit/common/ri_tb_cmn_clk_gate.sv
dv/unit/common/ri_tb_cmn_fifo.sv
dv/unit/common/ri_tb_cmn_fifo_one.sv
dv/unit/common/ri_tb_cmn_hs_cdc.sv
dv/unit/common/ri_tb_cmn_hs_cdc_one.sv
dv/unit/common/ri_tb_cmn_lzc.sv
dv/unit/common/ri_tb_cmn_lzc_one.sv
dv/unit/common/ri_tb_cmn_popcount.sv
dv/unit/common/ri_tb_cmn_popcount_one.sv
dv/unit/common/ri_tb_cmn_ram.sv
dv/unit/common/ri_tb_cmn_ram_1p_one.sv
dv/unit/common/ri_tb_cmn_ram_1r1w_one.sv
dv/unit/common/ri_tb_cmn_reg_slice.sv
dv/unit/common/ri_tb_cmn_reset_sync.sv
dv/unit/common/ri_tb_cmn_rr_arb.sv
dv/unit/common/ri_tb_cmn_rr_arb_one.sv
dv/unit/common/ri_tb_cmn_secded.sv
dv/unit/common/ri_tb_cmn_secded_one.sv
dv/unit/common/ri_tb_cmn_sync.sv
dv/unit/common/ri_tb_cmn.sv
