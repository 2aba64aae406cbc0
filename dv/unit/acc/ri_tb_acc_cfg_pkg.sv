// ri_tb_acc_cfg_pkg: configuration, widths, pipeline timing and types of the accumulator
// unit testbench. One build serves one configuration; the test runner adds
// +define+RI_CONFIG_SENSOR for Sensor-hub.
package ri_tb_acc_cfg_pkg;
  import ri_cfg_pkg::*;

  localparam cfg_t CFG = `ifdef RI_CONFIG_SENSOR CFG_SENSOR `else CFG_VISION `endif;
  localparam string CFG_NAME = `ifdef RI_CONFIG_SENSOR "sensor" `else "vision" `endif;

  localparam int unsigned S  = CFG.NUM_SLOTS;
  localparam int unsigned L  = CFG.NUM_LANES;
  localparam int unsigned E  = acc_entries(CFG);
  localparam int unsigned EW = acc_entry_w(CFG);
  localparam int unsigned CW = ACC_DW + 1 + ACC_CHK;   // codeword bits: data, poison, check

  // Pipeline timing from the accumulator chapter: the write stage W = U + 1 with U = 3 in
  // both configurations; an update issued d cycles after the previous update of its entry
  // takes the old value from the RAM (and its ECC) only when d >= RAM_DIST (write cycle
  // c - 4 or earlier); the update's decode stage is U - 1 and errors are reported one
  // cycle after the decode stage.
  localparam int unsigned STG_W     = 4;
  localparam int unsigned RAM_DIST  = 5;
  localparam int unsigned UPD_DEC   = 2;
  localparam int unsigned DRN_DEC   = 2;
  // BF16 (accumulator chapter, Read-modify-write pipeline): the RAM write of a BF16 group
  // is WF + PRE cycles after its port cycle: 7 in both configurations (Sensor-hub: from
  // the cycle of its qlast product).
  localparam bit          SENSOR    = `ifdef RI_CONFIG_SENSOR 1'b1 `else 1'b0 `endif;
  localparam int unsigned STG_WF    = 7;
  localparam int unsigned FDIST_MAX = 7;   // distance histogram: index FDIST_MAX = that or more
  // INT4 (accumulator chapter, INT4 layers): the sum write of a group is STG_WS cycles
  // after its port cycle (W4A8; W4A16 adds PRE = 2), the sum decode SUM_DEC; a fold reads
  // a sum row from the RAM when the row's last write was SUM_RAM_DIST or more cycles
  // earlier (issue distance).
  localparam int unsigned STG_WS       = 10;
  localparam int unsigned BF_PRE       = 2;
  localparam int unsigned SUM_DEC      = 7;
  localparam int unsigned SUM_RAM_DIST = 6;
  localparam int unsigned I4DIST_MAX   = 9;  // histograms: index I4DIST_MAX = that or more

  localparam longint      WATCHDOG   = 1_500_000;  // cycles per test
  localparam int unsigned IDLE_QUIET = 8;          // quiet cycles after which o_idle is due

  typedef logic [S-1:0][L-1:0][31:0]        prod_t;
  typedef logic [S-1:0][L-1:0]              ppois_t;
  typedef logic [S-1:0][1:0]                row_t;
  typedef logic [ACC_ROWS-1:0][L-1:0][31:0] ent_data_t;
  typedef logic [ACC_ROWS-1:0][L-1:0]       ent_pois_t;

  // outcome of one read of an entry's word 0 (the only word injection touches)
  typedef enum int {RD_CLEAN, RD_CE, RD_UE} rd_kind_e;
  typedef struct {
    rd_kind_e   kind;
    logic [6:0] syndrome;
  } rd_res_t;

endpackage
