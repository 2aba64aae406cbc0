// File list of the top-level test on the Sensor-hub netlist (syn/run_gls.sh): the RTL
// packages, the memory macro models, the gate-level shell of ri_npu_top and the top-level
// testbench of dv/tb.f without the RTL. syn/run_gls.sh adds the netlist, the clock-gate
// cell model and the unit libraries.
-f rtl/pkg/pkg.f
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_256x34.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
dv/gls/ri_npu_top.sv
dv/tb/ri_tb_cfg_pkg.sv
dv/tb/ri_axi_if.sv
dv/tb/ri_apb_if.sv
dv/tb/ri_irq_if.sv
+incdir+dv/model
dv/model/ri_model_pkg.sv
+incdir+dv/env
dv/env/ri_env_pkg.sv
+incdir+dv/tests
dv/tests/ri_tests_pkg.sv
dv/tb/ri_tb_top.sv
