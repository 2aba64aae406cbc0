// ri_tb_acc_pkg: classes of the accumulator unit testbench, one per file: the SECDED
// column table of the accumulator word (ri_tb_acc_hsiao), the reference model
// (ri_tb_acc_model), the per-cycle harness (ri_tb_acc_harness) and one class per test,
// each extending the harness.
package ri_tb_acc_pkg;
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_tb_acc_cfg_pkg::*;

  // binary32 reference of the numerics chapter (C, DPI-C)
  import "DPI-C" function int unsigned ri_ref_fadd(input int unsigned a, input int unsigned b);
  import "DPI-C" function int unsigned ri_ref_bmul(input shortint unsigned w,
                                                   input shortint unsigned x);
  // smul of the numerics chapter (INT4 weights), this bench's own C reference
  import "DPI-C" function int unsigned ri_ref_smul_i(input int p, input shortint unsigned s);
  import "DPI-C" function int unsigned ri_ref_smul_f(input int unsigned p,
                                                     input shortint unsigned s);

  // fmul8 of the numerics chapter (FP8), the FP8 cell bench's C reference
  import "DPI-C" function int unsigned ri_ref8_fmul8(input byte unsigned w,
                                                     input byte unsigned w_e5m2,
                                                     input byte unsigned x,
                                                     input byte unsigned x_e5m2);

  `include "ri_tb_acc_hsiao.svh"
  `include "ri_tb_acc_model.svh"
  `include "ri_tb_acc_harness.svh"
  `include "ri_tb_acc_t_fwd.svh"
  `include "ri_tb_acc_t_random.svh"
  `include "ri_tb_acc_t_wrap.svh"
  `include "ri_tb_acc_t_reset.svh"
  `include "ri_tb_acc_t_flush.svh"
  `include "ri_tb_acc_t_inject.svh"
  `include "ri_tb_acc_t_inject_every.svh"
  `include "ri_tb_acc_t_bf16.svh"
  `include "ri_tb_acc_t_mix.svh"
  `include "ri_tb_acc_t_int4.svh"
  `include "ri_tb_acc_t_errq.svh"
  `include "ri_tb_acc_t_fp8.svh"

endpackage
