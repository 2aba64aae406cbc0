rtl/pkg/ri_cfg_pkg.sv
rtl/pkg/ri_pkg.sv
rtl/pkg/ri_reg_pkg.sv
dv/tb/ri_tb_cfg_pkg.sv
dv/tb/ri_axi_if.sv
dv/tb/ri_apb_if.sv
dv/tb/ri_irq_if.sv
+incdir+dv/model
dv/model/ri_model_pkg.sv
+incdir+dv/env
dv/env/ri_env_pkg.sv
+incdir+dv/tb
dv/tb/ri_tb_model.sv
dv/tb/ri_tb_axi.sv
dv/unit/fp/ri_tb_fp_ref.c
