rtl/bsch/ri_bsch_pkg.sv
rtl/bsch/ri_bsch_penc.sv
rtl/bsch/ri_bsch_dly.sv
rtl/bsch/ri_bsch_tq.sv
rtl/bsch/ri_bsch_pack.sv
rtl/bsch/ri_bsch_bquad.sv
rtl/bsch/ri_bsch_bprod.sv
rtl/bsch/ri_bsch_fquad.sv
rtl/bsch/ri_bsch_fhalf.sv
rtl/bsch/ri_bsch_gq.sv
rtl/bsch/ri_bsch_err.sv
rtl/bsch/ri_bsch_top.sv
