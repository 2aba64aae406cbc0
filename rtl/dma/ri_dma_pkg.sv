// ri_dma_pkg: types shared by the sub-modules of the DMA engine and AXI manager.
// Configuration-independent: byte offsets and beat counts are sized for the widest
// supported beat (32 bytes) and the largest row (65535 bytes); each module uses the low
// bits its configuration needs. No logic.
package ri_dma_pkg;
  import ri_cfg_pkg::*;

  localparam int unsigned OFFW = 5;  // byte offset within a beat (beats up to 32 bytes)
  localparam int unsigned BEATW = 17;  // beats or words covering one row
  localparam int unsigned BLENW = 4;  // AXI LEN of one burst (at most MAX_BURST beats)
  localparam int unsigned PAGE_BYTES = 4096;  // bursts never cross this boundary

  // One row of a task, as produced by the 3-D address walk.
  typedef struct packed {
    logic [AXI_AW-1:0] ext_addr;   // external byte address of the row's first byte
    logic [SPM_AW-1:0] spm_addr;   // scratchpad byte address of the row's first byte
    logic [15:0]       bytes;      // row length in bytes, >= 1
    logic [BEATW-1:0]  ext_beats;  // external beats covering the row
    logic [BEATW-1:0]  spm_words;  // scratchpad words covering the row
    logic              last;       // last row of the task
  } dma_row_t;

  // Realigner job for one row: source beats in, destination words out.
  typedef struct packed {
    logic [OFFW-1:0]   src_off;    // byte offset of the row's first byte in source beat 0
    logic [OFFW-1:0]   dst_off;    // byte offset of the row's first byte in dest word 0
    logic [OFFW-1:0]   dst_end;    // byte offset of the row's last byte in its dest word
    logic [BEATW-1:0]  src_beats;  // source beats of the row
    logic [BEATW-1:0]  dst_words;  // destination words of the row
    logic [SPM_AW-1:0] dst_word;   // address of destination word 0 (scratchpad side)
  } dma_rjob_t;

  // One INCR burst on the external side.
  typedef struct packed {
    logic [AXI_AW-1:0] addr;  // beat-aligned start address
    logic [BLENW-1:0]  len;   // beats - 1
    logic              last;  // last burst of the task
  } dma_burst_t;

  // Read burst bookkeeping from AR issue to its last R beat (load channels).
  typedef struct packed {
    logic [AXI_AW-1:0] addr;  // burst start address, for error reports
    logic [BLENW-1:0]  len;   // beats - 1
    logic [7:0]        slot;  // first reorder-buffer slot reserved for the burst
  } dma_rd_trk_t;

  // ---------------------------------------------------------------- FIFO parity
  // Internal FIFO IDs of the DMA engine (injection target INJ_FIFO, err_info[5:0]): IDs
  // 21..28 consecutive from FID_LOAD, then 31..33 consecutive from FID_CREQ. Index f of
  // the unit's parity vectors is ID fid_of(f): FID_LOAD + f below NFID_A, else FID_CREQ +
  // f - NFID_A.
  localparam ri_pkg::fifo_id_t FID_LOAD = ri_pkg::FID_DMA_LOAD;  // reorder buffer, trackers
  localparam ri_pkg::fifo_id_t FID_STORE = ri_pkg::FID_DMA_STORE;  // store W buffer
  localparam ri_pkg::fifo_id_t FID_FETCH = ri_pkg::FID_DMA_FETCH;  // fetch return buffer
  localparam ri_pkg::fifo_id_t FID_ROW = ri_pkg::FID_DMA_ROW;  // store read-row FIFO
  localparam ri_pkg::fifo_id_t FID_RALN = ri_pkg::FID_DMA_RALN;  // realigner job FIFOs
  localparam ri_pkg::fifo_id_t FID_SRSP = ri_pkg::FID_DMA_SRSP;  // store response FIFO
  localparam ri_pkg::fifo_id_t FID_BTRK = ri_pkg::FID_DMA_BTRK;  // store B tracker
  localparam ri_pkg::fifo_id_t FID_WORD = ri_pkg::FID_DMA_WORD;  // W-order FIFO
  localparam ri_pkg::fifo_id_t FID_CREQ = ri_pkg::FID_DMA_CREQ;  // client request FIFOs
  localparam ri_pkg::fifo_id_t FID_CPLB = ri_pkg::FID_DMA_CPLB;  // completion B buffer
  localparam ri_pkg::fifo_id_t FID_WDOG = ri_pkg::FID_DMA_WDOG;  // watchdog issue times
  localparam int unsigned NFID_A = 8;  // IDs from FID_LOAD (21..28)
  localparam int unsigned NFID_B = 3;  // IDs from FID_CREQ (31..33)
  localparam int unsigned NFID = NFID_A + NFID_B;  // FIFO IDs of the unit
  localparam int unsigned FI_LOAD = 0;  // indices into the parity vectors
  localparam int unsigned FI_STORE = 1;
  localparam int unsigned FI_FETCH = 2;
  localparam int unsigned FI_ROW = 3;
  localparam int unsigned FI_RALN = 4;
  localparam int unsigned FI_SRSP = 5;
  localparam int unsigned FI_BTRK = 6;
  localparam int unsigned FI_WORD = 7;
  localparam int unsigned FI_CREQ = 8;
  localparam int unsigned FI_CPLB = 9;
  localparam int unsigned FI_WDOG = 10;

  // FIFO ID of index f of the parity vectors.
  function automatic ri_pkg::fifo_id_t fid_of(input int unsigned f);
    if (f < NFID_A) begin
      return FID_LOAD + ri_pkg::FIFO_ID_W'(f);
    end
    return FID_CREQ + ri_pkg::FIFO_ID_W'(f - NFID_A);
  endfunction

  // Control-field parity of storage that outlives a command is fatal (ERR_CTRL_PAR).
  function automatic logic fid_ctrl_fatal(input ri_pkg::fifo_id_t fid);
    return (fid == FID_FETCH) || (fid == FID_BTRK) || (fid == FID_WORD) || (fid == FID_CREQ) ||
        (fid == FID_CPLB) || (fid == FID_WDOG);
  endfunction

  localparam int unsigned MAX_LANES = 4;  // 64-bit lanes of the widest beat

  // Even parity of each 64-bit lane together with its poison bit ({poison, data} of the
  // lane); lanes at or above n are zero.
  function automatic logic [MAX_LANES-1:0] lane_parity(input logic [MAX_LANES*SUB_BITS-1:0] data,
                                                       input logic [MAX_LANES-1:0] poison,
                                                       input int unsigned n);
    logic [MAX_LANES-1:0] par;
    par = '0;
    for (int l = 0; l < MAX_LANES; l++) begin
      if (l < n) begin
        par[l] = ^{poison[l], data[l*SUB_BITS+:SUB_BITS]};
      end
    end
    return par;
  endfunction

endpackage
