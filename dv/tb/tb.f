-f rtl/ri_npu.f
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
