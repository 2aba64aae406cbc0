rtl/common/ri_bf16_mul.sv
rtl/mac/ri_mac_cell.sv
rtl/mac/ri_mac_top.sv
