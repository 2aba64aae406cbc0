rtl/bsch/ri_bsch_pkg.sv
rtl/bsch/ri_bsch_penc.sv
rtl/bsch/ri_bsch_dly.sv
rtl/bsch/ri_bsch_pack.sv
rtl/bsch/ri_bsch_top.sv
