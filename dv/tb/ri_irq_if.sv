// ri_irq_if: the three level interrupts (core clock) and the test-enable input, plus
// read-only probes of internal nets of the block that the race and alignment tests watch
// (driven by ri_tb_top through hierarchical references; undriven in benches without the
// block). Probes: the eight error reports, flush and DMA abort, the DMA scratchpad write
// handshake, the scrubber's read grant, the post-processor's read waits, tile delivery to
// the scheduler, MAC issue, the software-abort pulse, the command processor's busy flag
// and tag, the hand-over of a completion record to the completion writer (with its tag),
// and the band sequencer's counts of finished band loads and finished band stores (the
// index of the band whose load or store is in progress: loads and stores each run one
// band at a time, in band order).
interface ri_irq_if (
  input logic clk
);
  logic             irq_done;
  logic             irq_ce;
  logic             irq_fatal;
  logic             test_en;
  // probes
  logic [7:0]       p_err_valid;
  logic [7:0][3:0]  p_err_cls;
  logic [7:0][3:0]  p_err_src;
  logic [7:0][39:0] p_err_addr;
  logic [7:0][31:0] p_err_info;
  logic             p_flush;
  logic             p_dma_abort;
  logic             p_dma_idle;
  logic             p_dma_wr_hs;    // DMA load write accepted by the scratchpad
  logic [31:0]      p_dma_wr_addr;  // its word address
  logic             p_scrub_hs;     // scrubber read granted
  logic [31:0]      p_scrub_addr;   // its word address
  logic             p_vpp_rd_wait;  // post-processor read offered and not accepted
  logic             p_tile_hs;      // at least one tile delivered to the scheduler
  logic             p_mac_valid;    // the MAC array issues
  logic             p_sw_abort;     // software-abort pulse in the core domain
  logic             p_busy;         // a command is executing
  logic [15:0]      p_cur_tag;      // tag of the executing command
  logic             p_rec_take;     // a completion record is handed to the writer
  logic [15:0]      p_rec_tag;      // its tag
  logic [15:0]      p_band_ld;      // band loads finished in the executing command
  logic [15:0]      p_band_st;      // band stores finished in the executing command
endinterface
