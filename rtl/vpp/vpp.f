rtl/vpp/ri_vpp_lane.sv
rtl/vpp/ri_vpp_pipe.sv
rtl/vpp/ri_vpp_param.sv
rtl/vpp/ri_vpp_addr.sv
rtl/vpp/ri_vpp_xpose.sv
rtl/vpp/ri_vpp_ctrl.sv
rtl/vpp/ri_vpp_top.sv
