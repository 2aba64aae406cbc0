// ri_reg_pkg: APB register map of Rialto-NPU (byte offsets in the 4 KiB window).
// All registers are 32 bits. Field positions are documented in the register chapter of
// the specification; the C header in sw/ mirrors these offsets. No logic.
package ri_reg_pkg;

  localparam logic [11:0] REG_ID = 12'h000;  // RO identification
  localparam logic [11:0] REG_CFG0 = 12'h004;  // RO slots, lanes, banks, queue
  localparam logic [11:0] REG_CFG1 = 12'h008;  // RO scratchpad/acc KiB, AXI bytes
  localparam logic [11:0] REG_CTRL = 12'h010;  // RW enable, stop-on-error, pulses
  localparam logic [11:0] REG_STATUS = 12'h014;  // RO busy, stopped, fatal, queue
  localparam logic [11:0] REG_RING_BASE_LO = 12'h020;  // RW descriptor ring base [31:0]
  localparam logic [11:0] REG_RING_BASE_HI = 12'h024;  // RW descriptor ring base [39:32]
  localparam logic [11:0] REG_RING_SIZE = 12'h028;  // RW log2(entries) [3:0]
  localparam logic [11:0] REG_RING_PROD = 12'h02C;  // RW producer index (doorbell)
  localparam logic [11:0] REG_RING_CONS = 12'h030;  // RO consumer index
  localparam logic [11:0] REG_CPL_BASE_LO = 12'h034;  // RW completion ring base [31:0]
  localparam logic [11:0] REG_CPL_BASE_HI = 12'h038;  // RW completion ring base [39:32]
  localparam logic [11:0] REG_IRQ_STATUS = 12'h040;  // W1C done, ce, fatal, cmd error
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h044;  // RW
  localparam logic [11:0] REG_ERR_POLICY = 12'h050;  // RW abort-instead-of-poison bits
  localparam logic [11:0] REG_ERR_FIRST0 = 12'h060;  // RO valid, class, source
  localparam logic [11:0] REG_ERR_FIRST1 = 12'h064;  // RO address [31:0]
  localparam logic [11:0] REG_ERR_FIRST2 = 12'h068;  // RO address [39:32], tag
  localparam logic [11:0] REG_ERR_FIRST3 = 12'h06C;  // RO detail (err_info)
  localparam logic [11:0] REG_ERR_CLEAR = 12'h070;  // WO 1: clear the capture
  localparam logic [11:0] REG_CE_SPM = 12'h074;  // RO corrected scratchpad errors
  localparam logic [11:0] REG_CE_ACC = 12'h078;  // RO corrected accumulator errors
  localparam logic [11:0] REG_CE_THRESH = 12'h07C;  // RW o_irq_ce threshold
  localparam logic [11:0] REG_INJ_CTRL = 12'h080;  // RW target, every, arm
  localparam logic [11:0] REG_INJ_MASK_LO = 12'h084;  // RW bits to flip [31:0]
  localparam logic [11:0] REG_INJ_MASK_HI = 12'h088;  // RW bits to flip [63:32]
  localparam logic [11:0] REG_INJ_MASK_X = 12'h08C;  // RW bits to flip [72:64]
  localparam logic [11:0] REG_WDOG_RD = 12'h090;  // RW read watchdog limit
  localparam logic [11:0] REG_WDOG_WR = 12'h094;  // RW write watchdog limit
  localparam logic [11:0] REG_DRAIN_LIMIT = 12'h098;  // RW abort drain limit
  localparam logic [11:0] REG_SCRUB_CTRL = 12'h0A0;  // RW enable [0]
  localparam logic [11:0] REG_SCRUB_INTV = 12'h0A4;  // RW interval [23:0]
  localparam logic [11:0] REG_STARVE_LIMIT = 12'h0A8;  // RW starvation limit [7:0]
  localparam logic [11:0] REG_PERF_CYC_LO = 12'h0C0;  // RO cycles while enabled [31:0]
  localparam logic [11:0] REG_PERF_CYC_HI = 12'h0C4;  // RO [63:32]
  localparam logic [11:0] REG_PERF_BUSY = 12'h0C8;  // RO cycles with a command running
  localparam logic [11:0] REG_PERF_CMDS = 12'h0CC;  // RO completion records written
  localparam logic [11:0] REG_PERF_BAR_LOAD = 12'h0D0;  // RO band load waited for a buffer
  localparam logic [11:0] REG_PERF_BAR_IN = 12'h0D4;  // RO compute waited for a full input
  localparam logic [11:0] REG_PERF_BAR_OUT = 12'h0D8;  // RO compute waited for an output
  localparam logic [11:0] REG_PERF_BAR_STORE = 12'h0DC;  // RO band store waited for its band

  // CTRL fields.
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_STOP_ON_ERR = 1;
  localparam int unsigned CTRL_RESUME = 2;  // write 1: pulse, reads 0
  localparam int unsigned CTRL_SW_ABORT = 3;  // write 1: pulse, reads 0

  // IRQ_STATUS / IRQ_ENABLE fields.
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_CE = 1;
  localparam int unsigned IRQ_FATAL = 2;
  localparam int unsigned IRQ_CMD_ERR = 3;

  // INJ_CTRL fields.
  localparam int unsigned INJ_TARGET_LSB = 0;  // [3:0] inj_target_e
  localparam int unsigned INJ_EVERY = 4;
  localparam int unsigned INJ_ARM = 5;  // cleared by hardware after a single shot

  localparam logic [31:0] ID_VALUE = 32'h5249_0100;  // "RI", version 1.0

endpackage
