rtl/top/ri_npu_top.sv
