Registers
=========

The block has one 4 KiB register window on its APB4 subordinate. Every register is 32
bits wide at a 4-byte aligned byte offset. The SystemVerilog package ``ri_reg_pkg`` holds
the offsets and the fields it names, ``ri_ras_pkg`` the remaining field positions, and the
C header ``sw/ri_npu_regs.h`` mirrors both. The register file lives in the core clock
domain; ``ri_ras_top`` carries each APB access to it (see the RAS unit chapter).

Access rules
------------

* Access types: RO read-only, RW read-write, W1C write one to clear, WO write-only
  (reads return zero without an error), W1P write one to pulse (reads return zero).
* PSTRB: a write updates only the bytes whose strobe is set. A pulse or clear bit acts
  only when the strobe of its byte is set.
* PSLVERR is returned, and nothing changes, for an offset that is not in the map below
  (including offsets that are not 4-byte aligned), for a write to an RO register, for the
  refused injection writes (INJ_CTRL and INJ_MASK below), and for any access while the
  core domain is in reset. A read that fails returns zero.
* Reserved bits read as zero; writes to them are ignored.
* PPROT is ignored: every register is accessible at every protection level.
* Every transfer has at least one wait state. Configuration registers take effect in
  the core domain in the cycle after the write executes there.

Register map
------------

====== ================ ====== ============ ==============================================
offset name             access reset        function
====== ================ ====== ============ ==============================================
0x000  ID               RO     0x52490100   identification: "RI", version 1.0
0x004  CFG0             RO     config       array and queue configuration
0x008  CFG1             RO     config       memory and bus configuration
0x010  CTRL             RW     0x0          enable, stop on error, resume, abort
0x014  STATUS           RO     --           command processor status
0x020  RING_BASE_LO     RW     0x0          descriptor ring base, bits [31:6]
0x024  RING_BASE_HI     RW     0x0          descriptor ring base, bits [39:32]
0x028  RING_SIZE        RW     0x4          log2 of the ring entries
0x02C  RING_PROD        RW     0x0          producer index (doorbell)
0x030  RING_CONS        RO     0x0          consumer index
0x034  CPL_BASE_LO      RW     0x0          completion ring base, bits [31:5]
0x038  CPL_BASE_HI      RW     0x0          completion ring base, bits [39:32]
0x040  IRQ_STATUS       W1C    0x0          interrupt status
0x044  IRQ_ENABLE       RW     0x0          interrupt enables
0x050  ERR_POLICY       RW     0x0          abort instead of poison, per data error
0x060  ERR_FIRST0       RO     0x0          first error: valid, multi, class, source
0x064  ERR_FIRST1       RO     0x0          first error: address [31:0]
0x068  ERR_FIRST2       RO     0x0          first error: address [39:32], command tag
0x06C  ERR_FIRST3       RO     0x0          first error: detail
0x070  ERR_CLEAR        WO     --           clear the capture, clear the counters
0x074  CE_SPM           RO     0x0          corrected scratchpad errors
0x078  CE_ACC           RO     0x0          corrected accumulator errors
0x07C  CE_THRESH        RW     0x1          corrected-error interrupt threshold
0x080  INJ_CTRL         RW     0x0          error injection target and mode
0x084  INJ_MASK_LO      RW     0x0          bits to flip [31:0]
0x088  INJ_MASK_HI      RW     0x0          bits to flip [63:32]
0x08C  INJ_MASK_X       RW     0x0          bits to flip [72:64]
0x090  WDOG_RD          RW     0x1000       read-response watchdog limit
0x094  WDOG_WR          RW     0x1000       write-response watchdog limit
0x098  DRAIN_LIMIT      RW     0x10000      abort drain limit
0x0A0  SCRUB_CTRL       RW     0x0          scrubber enable
0x0A4  SCRUB_INTV       RW     0x400        scrubber interval
0x0A8  STARVE_LIMIT     RW     0x10         scratchpad arbiter starvation limit
0x0C0  PERF_CYC_LO      RO     0x0          cycles while enabled [31:0]
0x0C4  PERF_CYC_HI      RO     0x0          cycles while enabled [63:32], latched
0x0C8  PERF_BUSY        RO     0x0          cycles with a command executing
0x0CC  PERF_CMDS        RO     0x0          completion records written
0x0D0  PERF_BAR_LOAD    RO     0x0          cycles a band load waited for an input buffer
0x0D4  PERF_BAR_IN      RO     0x0          cycles compute waited for a full input buffer
0x0D8  PERF_BAR_OUT     RO     0x0          cycles compute waited for an output buffer
0x0DC  PERF_BAR_STORE   RO     0x0          cycles a band store waited for its band
====== ================ ====== ============ ==============================================

Fields
------

ID (0x000, RO)
  ``[31:0]`` 0x52490100.

CFG0 (0x004, RO), from the configuration the block was built with
  ``[7:0]`` weight slots (32 Vision-inference, 4 Sensor-hub); ``[15:8]`` pixel lanes
  (16 / 4); ``[23:16]`` scratchpad banks (16 / 4); ``[31:24]`` descriptor queue entries
  (16 / 4).

CFG1 (0x008, RO)
  ``[15:0]`` scratchpad size in KiB (1024 / 32); ``[23:16]`` accumulator buffer size in
  KiB, both banks (64 / 4); ``[31:24]`` AXI data width in bytes (32 / 8).

CTRL (0x010)
  ``[0]`` ENABLE, RW: fetch and execute descriptors. ``[1]`` STOP_ON_ERR, RW: after an
  aborted command the queue stops until RESUME. ``[2]`` RESUME, W1P: restart a stopped
  queue. ``[3]`` SW_ABORT, W1P: abort the executing command (error class SW_ABORT).

STATUS (0x014, RO)
  ``[0]`` BUSY: a command is executing. ``[1]`` STOPPED: the queue stopped after an error.
  ``[2]`` FATAL: a fatal error occurred; only a reset recovers. ``[15:8]`` descriptors in
  the queue: fetched and not yet through the descriptor check (the one being checked
  included; the checked command waiting for dispatch and the executing one are not
  counted). ``[31:16]`` tag of the executing command.

RING_BASE_LO / RING_BASE_HI (0x020 / 0x024, RW)
  Descriptor ring base byte address, 40 bits: LO ``[31:6]`` holds bits 31:6 (bits
  ``[5:0]`` read zero: the base is 64-byte aligned), HI ``[7:0]`` holds bits 39:32.

RING_SIZE (0x028, RW)
  ``[3:0]`` log2 of the number of ring entries, 1..15; reset 4 (16 entries). The value 0
  is reserved.

RING_PROD (0x02C, RW)
  ``[15:0]`` producer index, modulo 2^16. A write with either of the two low byte strobes
  set is the doorbell: the command processor fetches every descriptor from RING_CONS up to
  the new RING_PROD.

RING_CONS (0x030, RO)
  ``[15:0]`` consumer index: incremented once per completion record written.

CPL_BASE_LO / CPL_BASE_HI (0x034 / 0x038, RW)
  Completion ring base byte address, 40 bits: LO ``[31:5]`` (bits ``[4:0]`` read zero: the
  base is 32-byte aligned), HI ``[7:0]`` bits 39:32. The completion ring has as many
  32-byte slots as the descriptor ring.

IRQ_STATUS (0x040, W1C) and IRQ_ENABLE (0x044, RW)
  Same layout: ``[0]`` DONE, a completion record of a descriptor with ``irq_en`` was
  written; ``[1]`` CE, a corrected error was counted while a counter was at or above
  CE_THRESH; ``[2]`` FATAL, the command processor reported a fatal error or any unit
  reported an error of class DQ_PARITY, CTRL_PAR or HUNG; ``[3]`` CMD_ERR, a command
  completed with status ABORTED. A status bit set by an event in the same cycle as the
  write that clears it stays set. The interrupt outputs are levels:
  ``o_irq_done = (DONE & DONE_EN) | (CMD_ERR & CMD_ERR_EN)``,
  ``o_irq_ce = CE & CE_EN``, ``o_irq_fatal = FATAL & FATAL_EN``.

ERR_POLICY (0x050, RW)
  One bit per data-error class; 1 aborts the command instead of poisoning the data and
  continuing: ``[0]`` RD_BUS, ``[1]`` RPOISON, ``[2]`` SPM_UE, ``[3]`` ACC_UE,
  ``[4]`` FIFO_DATA.

ERR_FIRST0..3 (0x060..0x06C, RO): first-error capture
  The first error reported after reset or after the last ERR_CLEAR.CAPTURE is held until
  the next ERR_CLEAR.CAPTURE. When several units report in one cycle, the lowest error
  input index wins (DMA, weight decoder, scratchpad, accumulator, post-processor,
  activation window, bitmap scheduler, command processor). ERR_FIRST0: ``[0]`` VALID,
  ``[1]`` MULTI (another error was reported while the capture was held, or several in the
  capture cycle), ``[2]`` LOST (a unit dropped an error report because its own report
  queue was full, so the report reached neither the log nor the command processor; set
  until ERR_CLEAR.CAPTURE, a loss in the clearing cycle stays set; independent of
  VALID), ``[11:8]`` error class, ``[15:12]`` source unit. ERR_FIRST1: address
  bits 31:0. ERR_FIRST2: ``[7:0]`` address bits 39:32, ``[31:16]`` tag of the command
  executing when the error was captured. ERR_FIRST3: class-specific detail (``err_info``
  of the data-formats chapter). All but LOST read zero while VALID is clear.

ERR_CLEAR (0x070, WO)
  ``[0]`` CAPTURE: clear the first-error capture and LOST (an error reported in the same
  cycle is captured anew). ``[1]`` CE: clear both corrected-error counters.

CE_SPM / CE_ACC (0x074 / 0x078, RO)
  Corrected scratchpad / accumulator errors, 32-bit, saturating at 0xFFFFFFFF, cleared by
  ERR_CLEAR.CE.

CE_THRESH (0x07C, RW)
  ``[15:0]`` threshold; reset 1, so every corrected error sets IRQ_STATUS.CE. Each counted
  corrected error that leaves either counter at or above the threshold sets
  IRQ_STATUS.CE. 0 disables the event.

INJ_CTRL (0x080, RW)
  ``[3:0]`` TARGET: 0 none, 1 scratchpad write, 2 accumulator write, 3 descriptor queue
  write, 4 internal FIFO write (INJ_FIFO), 5 AXI read response data. ``[4]`` EVERY: 0 inject
  once, 1 inject on every access of the target. ``[5]`` ARM: injection armed; with EVERY
  clear, hardware clears ARM once the injection has been applied (a software write of
  INJ_CTRL in the same cycle wins). A write whose value (after the byte strobes) has ARM
  set and TARGET 4 while INJ_MASK_LO ``[5:0]`` is 36 or more (``ri_pkg::FIFO_IDS``: the
  ID names no storage, so the injection would never be applied) is refused: PSLVERR,
  INJ_CTRL keeps its value. Writing the mask first and then INJ_CTRL always works.

INJ_MASK_LO / INJ_MASK_HI / INJ_MASK_X (0x084 / 0x088 / 0x08C, RW)
  73 bits to flip in the target codeword, bit i flipping codeword bit i. Scratchpad
  sub-word: data 0..63, poison 64, check bits 65..72. Accumulator word: data 0..31,
  poison 32, check bits 33..39. AXI read data: data bits 0..63 of the beat. Internal FIFO
  (target 4): ``[5:0]`` the storage ID, 0..35 (errors chapter, Internal FIFO parity;
  ``ri_pkg::FIFO_ID_W`` = 6), ``[6]`` 0 flips the data-field parity, 1 the control-field
  parity of the next write; bits 7..72 are ignored. Any write to one of the three mask registers while
  INJ_CTRL.ARM is set is refused (PSLVERR, the mask keeps its value), whatever its byte
  strobes: the mask of an armed injection never changes. ARM is sampled when the write
  executes in the core domain; a single shot applied in that cycle still counts as armed.

WDOG_RD / WDOG_WR (0x090 / 0x094, RW)
  Core cycles a read burst may stay outstanding (AR grant to last R beat) / a write burst
  may wait for its response (AW grant to B) before it is reported with class TIMEOUT;
  the limit applies to every burst, not to the time without progress (errors chapter,
  Watchdogs). A TIMEOUT on a load or store burst fails the executing command; on a
  descriptor fetch or record write it is logged and starts the hung-bus wait of
  DRAIN_LIMIT. 0 disables the watchdog. Reset 4096.

DRAIN_LIMIT (0x098, RW)
  Core cycles an abort may wait for outstanding responses, and the command processor may
  wait for a descriptor-fetch or record-write response after its TIMEOUT, before the bus
  is declared hung (class HUNG, fatal). 0 disables the limit. Reset 65536.

SCRUB_CTRL (0x0A0, RW)
  ``[0]`` scrubber enable.

SCRUB_INTV (0x0A4, RW)
  ``[23:0]`` core cycles between scrubber reads. Reset 1024.

STARVE_LIMIT (0x0A8, RW)
  ``[7:0]`` cycles a scratchpad requester may wait before it is promoted. Reset 16.

PERF_CYC_LO / PERF_CYC_HI (0x0C0 / 0x0C4, RO)
  64-bit count of core cycles with CTRL.ENABLE set, wrapping. A read of PERF_CYC_LO
  latches the upper word; PERF_CYC_HI returns the latched value, so reading LO then HI
  gives one coherent 64-bit value.

PERF_BUSY (0x0C8, RO)
  Core cycles with a command executing (STATUS.BUSY), 32-bit, wrapping.

PERF_CMDS (0x0CC, RO)
  Completion records written (advances of RING_CONS), 32-bit, wrapping.

PERF_BAR_LOAD, PERF_BAR_IN, PERF_BAR_OUT, PERF_BAR_STORE (0x0D0 .. 0x0DC, RO)
  Barrier waits of band-streaming commands (dataflow chapter, Band streaming), 32-bit,
  wrapping, one count per core cycle in which the stage waits: a band load for an empty
  input buffer (``cp_sts_t.bar_load``), the compute for a full input buffer
  (``bar_in``) or, with its input full, for an empty output buffer (``bar_out``), a band
  store for a full output buffer (``bar_store``). Compute counts in at most one of
  PERF_BAR_IN and PERF_BAR_OUT per cycle. Resident compute, pool and DMA commands leave
  all four unchanged. Software reads them before and after a command and subtracts
  (modulo 2^32) to see which stage bounds it; the four reads are separate accesses, not
  one snapshot. The C driver's ``ri_npu_read_bar_waits`` reads the four in order.

All counters and the first-error capture are reset by the core-domain reset only.
