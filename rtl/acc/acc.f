rtl/acc/ri_acc_red.sv
rtl/acc/ri_acc_fadd_pt.sv
rtl/acc/ri_acc_bgrp.sv
rtl/acc/ri_acc_bred.sv
rtl/acc/ri_acc_facc.sv
rtl/acc/ri_acc_smul.sv
rtl/acc/ri_acc_ecc_dec.sv
rtl/acc/ri_acc_mem.sv
rtl/acc/ri_acc_rmw_add.sv
rtl/acc/ri_acc_rmw_wb.sv
rtl/acc/ri_acc_rmw_i4.sv
rtl/acc/ri_acc_rmw.sv
rtl/acc/ri_acc_fold.sv
rtl/acc/ri_acc_drain.sv
rtl/acc/ri_acc_errq.sv
rtl/acc/ri_acc_ctl.sv
rtl/acc/ri_acc_lane.sv
rtl/acc/ri_acc_top.sv
