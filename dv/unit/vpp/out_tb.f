// Post-processor output-path unit bench: packages, common cells, the post-processor, the
// reference model's output path (and the environment's parameter generators), the bench.
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/vpp/vpp.f
dv/tb/ri_tb_cfg_pkg.sv
dv/tb/ri_axi_if.sv
dv/tb/ri_apb_if.sv
dv/tb/ri_irq_if.sv
+incdir+dv/model
dv/model/ri_model_pkg.sv
+incdir+dv/env
dv/env/ri_env_pkg.sv
dv/unit/vpp/ri_tb_vpp_out.sv
