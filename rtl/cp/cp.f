rtl/cp/ri_cp_pkg.sv
rtl/cp/ri_cp_chk_pkg.sv
rtl/cp/ri_cp_mul.sv
rtl/cp/ri_cp_fetch.sv
rtl/cp/ri_cp_dq.sv
rtl/cp/ri_cp_check_band.sv
rtl/cp/ri_cp_check_int4.sv
rtl/cp/ri_cp_check.sv
rtl/cp/ri_cp_band.sv
rtl/cp/ri_cp_nest_slice.sv
rtl/cp/ri_cp_nest_jobq.sv
rtl/cp/ri_cp_nest.sv
rtl/cp/ri_cp_ev.sv
rtl/cp/ri_cp_rec.sv
rtl/cp/ri_cp_exec.sv
rtl/cp/ri_cp_err.sv
rtl/cp/ri_cp_cpl.sv
rtl/cp/ri_cp_top.sv
