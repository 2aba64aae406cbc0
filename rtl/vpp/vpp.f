rtl/vpp/ri_vpp_mul.sv
rtl/vpp/ri_vpp_lane_fp.sv
rtl/vpp/ri_vpp_lane.sv
rtl/vpp/ri_vpp_pipe.sv
rtl/vpp/ri_vpp_param.sv
rtl/vpp/ri_vpp_tbl.sv
rtl/vpp/ri_vpp_res.sv
rtl/vpp/ri_vpp_rdarb.sv
rtl/vpp/ri_vpp_addr.sv
rtl/vpp/ri_vpp_xpose.sv
rtl/vpp/ri_vpp_pool_org.sv
rtl/vpp/ri_vpp_pool_acc.sv
rtl/vpp/ri_vpp_pool.sv
rtl/vpp/ri_vpp_ctrl.sv
rtl/vpp/ri_vpp_top.sv
