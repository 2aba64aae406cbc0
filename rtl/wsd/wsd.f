rtl/wsd/ri_wsd_pkg.sv
rtl/wsd/ri_wsd_sadr.sv
rtl/wsd/ri_wsd_bload.sv
rtl/wsd/ri_wsd_walker.sv
rtl/wsd/ri_wsd_meta.sv
rtl/wsd/ri_wsd_tdec.sv
rtl/wsd/ri_wsd_val.sv
rtl/wsd/ri_wsd_rdmux.sv
rtl/wsd/ri_wsd_tq.sv
rtl/wsd/ri_wsd_scq.sv
rtl/wsd/ri_wsd_top.sv
