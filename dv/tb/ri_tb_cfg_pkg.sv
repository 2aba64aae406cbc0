// ri_tb_cfg_pkg: configuration of a testbench build. One build serves one configuration;
// the test runner adds +define+RI_CONFIG_SENSOR for Sensor-hub. Every environment class
// takes its widths from CFG here, so the virtual interface types match the DUT.
package ri_tb_cfg_pkg;
  import ri_cfg_pkg::*;

  localparam cfg_t CFG = `ifdef RI_CONFIG_SENSOR CFG_SENSOR `else CFG_VISION `endif;
  localparam int unsigned CONFIG_ID = `ifdef RI_CONFIG_SENSOR CONFIG_SENSOR `else
    CONFIG_VISION `endif;
  localparam int unsigned WB   = CFG.WORD_BITS;       // AXI data / scratchpad word bits
  localparam int unsigned WBY  = CFG.WORD_BITS / 8;   // bytes per beat
  localparam int unsigned NSUB = CFG.WORD_BITS / 64;  // poison lanes per beat
  localparam string CFG_NAME = `ifdef RI_CONFIG_SENSOR "sensor" `else "vision" `endif;

endpackage
