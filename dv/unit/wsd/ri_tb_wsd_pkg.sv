// ri_tb_wsd_pkg: classes of the weight stream decoder unit testbench. One build serves one
// configuration: RI_CONFIG_SENSOR selects Sensor-hub, otherwise Vision-inference. The
// classes are the weight image with its scale table, encoded from the data formats
// chapter (ri_tb_wsd_img), the loop-nest job list of the dataflow chapter (ri_tb_wsd_jobs)
// and the expected tile stream and scale records of the weight stream decoder chapter
// and the interfaces chapter (ri_tb_wsd_model), computed from the tiles as generated, not
// from the encoded bytes.
package ri_tb_wsd_pkg;
  import ri_cfg_pkg::*;
  import ri_pkg::*;

  localparam cfg_t CFG = `ifdef RI_CONFIG_SENSOR CFG_SENSOR `else CFG_VISION `endif;
  localparam string CFG_NAME = `ifdef RI_CONFIG_SENSOR "sensor" `else "vision" `endif;

  localparam int unsigned TPC  = CFG.WSD_TPC;
  localparam int unsigned WBY  = CFG.WORD_BITS / 8;
  localparam int unsigned NSUB = CFG.WORD_BITS / SUB_BITS;
  localparam int unsigned WA   = spm_waddr_w(CFG);
  localparam int unsigned KS8  = kslice_cols(CFG);  // INT8 K-slice, tile columns
  localparam int unsigned NE   = acc_entries(CFG);  // accumulator entries per bank

  // One stored tile as generated: column, pattern, values in bitmap order.
  typedef struct {
    int unsigned col;
    logic [15:0] pattern;
    int          vals[16];  // j-th non-zero (INT8 -128..127, INT4 -8..7)
  } stile_t;

  // One expected tile on the decoder's output.
  typedef struct {
    tile_t t;
  } xtile_t;

  `include "ri_tb_wsd_img.svh"
  `include "ri_tb_wsd_jobs.svh"
  `include "ri_tb_wsd_model.svh"
endpackage
