// Arbiter proof harness in simulation: packages, the arbiter and its counters, harness,
// driver.
rtl/pkg/ri_cfg_pkg.sv
rtl/pkg/ri_pkg.sv
rtl/common/ri_rr_arb.sv
rtl/spm/ri_spm_starve.sv
rtl/spm/ri_spm_arb.sv
dv/formal/ri_fv_spm_arb.sv
dv/formal/ri_fv_spm_arb_tb.sv
