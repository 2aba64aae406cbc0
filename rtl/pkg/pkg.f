rtl/pkg/ri_cfg_pkg.sv
rtl/pkg/ri_pkg.sv
rtl/pkg/ri_reg_pkg.sv
