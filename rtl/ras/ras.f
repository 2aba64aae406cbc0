rtl/ras/ri_ras_pkg.sv
rtl/ras/ri_ras_apb.sv
rtl/ras/ri_ras_regs.sv
rtl/ras/ri_ras_errlog.sv
rtl/ras/ri_ras_perf.sv
rtl/ras/ri_ras_top.sv
