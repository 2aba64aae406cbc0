// Descriptor queue proof harness in simulation: packages, common cells, the queue,
// harness, driver.
rtl/pkg/ri_cfg_pkg.sv
rtl/pkg/ri_pkg.sv
rtl/cp/ri_cp_pkg.sv
rtl/common/ri_parity.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/ri_ram_1r1w.sv
rtl/cp/ri_cp_dq.sv
dv/formal/ri_fv_cp_dq.sv
dv/formal/ri_fv_cp_dq_tb.sv
