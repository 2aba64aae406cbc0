// ri_tb_fp8_pkg: the reference model's floating-point classes (ri_fp, ri_fp8 of
// dv/model), compiled on their own for the FP8 unit bench.
package ri_tb_fp8_pkg;
  `include "ri_fp.svh"
  `include "ri_fp8.svh"
endpackage
