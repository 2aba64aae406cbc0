rtl/awin/ri_awin_pkg.sv
rtl/awin/ri_awin_setup.sv
rtl/awin/ri_awin_walk.sv
rtl/awin/ri_awin_wpipe.sv
rtl/awin/ri_awin_buf.sv
rtl/awin/ri_awin_top.sv
