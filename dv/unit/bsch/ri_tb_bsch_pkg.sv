// ri_tb_bsch_pkg: classes of the bitmap scheduler unit testbench. One build serves one
// configuration: RI_CONFIG_SENSOR selects Sensor-hub, otherwise Vision-inference. The
// classes are the expected slot group (ri_tb_bsch_grp), the grouping model written from
// the bitmap scheduler chapter and the dataflow chapter (ri_tb_bsch_model), the tile
// stream generator that plays the weight stream decoder (ri_tb_bsch_gen) and the window
// buffer flags of the activation window (ri_tb_bsch_win).
package ri_tb_bsch_pkg;
  import ri_cfg_pkg::*;
  import ri_pkg::*;

  localparam cfg_t CFG = `ifdef RI_CONFIG_SENSOR CFG_SENSOR `else CFG_VISION `endif;
  localparam string CFG_NAME = `ifdef RI_CONFIG_SENSOR "sensor" `else "vision" `endif;

  localparam bit SENSOR = `ifdef RI_CONFIG_SENSOR 1'b1 `else 1'b0 `endif;
  localparam int unsigned S   = CFG.NUM_SLOTS;      // weight slots per group
  localparam int unsigned TPC = CFG.WSD_TPC;        // tiles per bundle
  localparam int unsigned KW  = kcol_w(CFG);        // window column width
  localparam int unsigned KS  = kslice_cols(CFG);   // tile columns per K-slice (INT8)
  localparam int unsigned KSB = CFG.WIN_CH / 8;     // BF16 K-slice (dataflow chapter)
  localparam int unsigned NE  = acc_entries(CFG);   // accumulator entries per bank

  // pattern classes of the generator
  typedef enum int unsigned {
    PM_RANDOM = 0,  // uniformly random non-zero 16-bit pattern
    PM_DENSE  = 1,  // 0xFFFF
    PM_SINGLE = 2,  // one bit
    PM_LOW    = 3,  // one to three bits
    PM_HIGH   = 4,  // thirteen to sixteen bits
    PM_MIXED  = 5   // each tile picks one of the above
  } pat_mode_e;

  `include "ri_tb_bsch_grp.svh"
  `include "ri_tb_bsch_model.svh"
  `include "ri_tb_bsch_gen.svh"
  `include "ri_tb_bsch_win.svh"
endpackage
