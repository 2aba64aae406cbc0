rtl/mac/ri_mac_bf16.sv
rtl/mac/ri_mac_fp8.sv
rtl/mac/ri_mac_cell.sv
rtl/mac/ri_mac_top.sv
