Integration guide
=================

This chapter is for the SoC integrator. It describes what the repository delivers, how the
block is configured, compiled and connected, which cells are technology mapping points,
what the timing constraints say, and how software brings the block up. It describes the
repository as it is; where a part is not built yet, the text says so.

Deliverable tree
----------------

============== ===========================================================================
folder         contents
============== ===========================================================================
``rtl/pkg``    ``ri_cfg_pkg`` (configurations, derived widths), ``ri_pkg`` (descriptor,
               completion-record and transaction structs, error classes, AXI IDs,
               scratchpad ports), ``ri_reg_pkg`` (register offsets and fields)
``rtl/common`` common cells: synchronizers, reset synchronizer, handshake CDC, FIFO,
               register slice, RAM wrappers, clock-gate wrapper, SECDED, parity,
               arbiter, popcount, leading-zero count; ``rtl/common/macros``:
               simulation models of the ASAP7 memory macros the RAM wrappers use
``rtl/<unit>`` one folder per unit: ``cp``, ``dma``, ``spm``, ``wsd``, ``bsch``, ``awin``,
               ``mac``, ``acc``, ``vpp``, ``ras``; ``rtl/top`` holds ``ri_npu_top``
``rtl/*.f``    ``rtl/ri_npu.f`` (whole design) and one ``.f`` list per folder
``dv``         testbenches, agents, reference model, scoreboard, coverage, test lists
               (see the verification chapter)
``doc``        this specification (reStructuredText)
``syn``        ``ri_npu.sdc`` (timing constraints of ``ri_npu_top``), ``ri_unit.sdc``,
               ``config.mk``, ``run_synth.sh``, ``ri_unit_sta.tcl``,
               ``io_paths_allowed.txt``, ``wrap/`` (see Synthesis)
``lint``       Verilator waiver file, Verible format flags, Yosys elaboration script
``sw``         ``ri_npu_regs.h`` (register map), ``ri_npu_drv.h`` / ``ri_npu_drv.c``
               (ring set-up, submission, completion polling)
``Makefile``   ``lint``, ``test``, ``elab`` targets (see Build targets)
============== ===========================================================================

The repository holds no netlist, layout or PDK file; the memory macros' LEF and Liberty
views come from the flow's ASAP7 platform, and ``rtl/common/macros`` holds only
behavioural models of them written for simulation. ``syn`` holds the block's SDC and the
synthesis settings of ``make synth`` (one flow config, one unit SDC, one wrapper per
unit, the timing script and the list of allowed unit input-to-output paths) and of ``make
pnr`` (``pnr.mk``, ``ri_unit_pnr.sdc``, ``run_pnr.sh``; see Place and route).

File lists and compile order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rtl/ri_npu.f`` includes the folder lists in this order, and every path in them is
relative to the repository root (run the tools from there)::

  rtl/pkg/pkg.f       ri_cfg_pkg, ri_pkg, ri_reg_pkg
  rtl/common/common.f ri_secded_pkg first, then the cells
  rtl/spm/spm.f
  rtl/dma/dma.f       ri_dma_pkg first
  rtl/cp/cp.f         ri_cp_pkg first
  rtl/wsd/wsd.f       ri_wsd_pkg first
  rtl/bsch/bsch.f     ri_bsch_pkg first
  rtl/awin/awin.f     ri_awin_pkg first
  rtl/mac/mac.f
  rtl/acc/acc.f
  rtl/vpp/vpp.f
  rtl/ras/ras.f       ri_ras_pkg first
  rtl/top/top.f       ri_npu_top

Packages must be compiled before their users: ``rtl/pkg`` first, then each unit's own
package at the head of its list. Within a unit the modules follow the packages (leaf
modules first); the order of modules does not matter to tools that resolve modules after
parsing. The top module is ``ri_npu_top``. The design is plain SystemVerilog (packed
structs, packages, generate blocks, concurrent assertions); the assertions sit in
```ifndef SYNTHESIS`` blocks.

Configurations
--------------

``ri_npu_top`` has one integer parameter, ``CONFIG``: 0 selects Vision-inference
(``CONFIG_VISION``, the default), 1 selects Sensor-hub (``CONFIG_SENSOR``). Any other value
elaborates as Vision-inference. ``cfg_select()`` in ``ri_cfg_pkg`` turns it into a
``cfg_t`` struct that is passed to every unit; ``cfg_check()`` is evaluated at elaboration
and an unsupported configuration stops elaboration with an ``$error``. The top level also
checks that the descriptor structs are 64 bytes and the completion record 32 bytes.

=================== ================================ ================= =================
``cfg_t`` field     meaning                          Vision-inference  Sensor-hub
=================== ================================ ================= =================
``NUM_SLOTS``       weight slots (array rows)        32                4
``NUM_LANES``       pixel lanes (array columns)      16                4
``WIN_CH``          INT8 K elements per K-slice      64                16
``WSD_TPC``         tiles per cycle, weight decoder  4                 2
``SPM_BYTES``       scratchpad capacity              1 MiB             32 KiB
``SPM_BANKS``       scratchpad banks                 16                4
``WORD_BITS``       scratchpad word = AXI data width 256               64
``ACC_BYTES``       accumulator buffer, both banks   64 KiB            4 KiB
``ACC_BANKS``       accumulator ping-pong banks      2                 2
``AXI_MAX_RD``      outstanding AXI reads            32                4
``AXI_MAX_WR``      outstanding AXI writes           16                2
``DQ_DEPTH``        descriptor queue entries         16                4
``ROB_BEATS``       read reorder buffer beats        256               64
=================== ================================ ================= =================

The INT8 array therefore runs 512 (Vision-inference) or 16 (Sensor-hub) multiply-accumulates
per cycle.

Derived and fixed widths (functions and constants of ``ri_cfg_pkg``):

=================================== ======================== ========================
quantity                            Vision-inference         Sensor-hub
=================================== ======================== ========================
AXI address / ID / LEN bits         40 / 4 / 8               40 / 4 / 8
AXI strobe bits (``WORD_BITS/8``)   32                       8
poison bits (``WORD_BITS/64``)      4                        1
scratchpad words, address bits      32768, 15                4096, 12
words per scratchpad bank           2048                     1024
accumulator entries per bank        128                      32
output channels per pass            512                      128
tile columns per K-slice            16                       4
CFG0 / CFG1 register value          0x10101020 / 0x20400400  0x04040404 / 0x08040020
=================================== ======================== ========================

Software can tell the configurations apart by CFG0 and CFG1 (register chapter).

Top-level ports
---------------

Widths are given as Vision-inference / Sensor-hub where they differ. Every port is
synchronous to the clock of its domain column (core: ``i_clk``, APB: ``i_pclk``) except
the two reset inputs (asserted asynchronously, see Clocks and resets) and ``i_test_en``
(static).

Core clock, reset and test

================ === ===== ======== ==================================================
port             dir width domain   function
================ === ===== ======== ==================================================
``i_clk``        in  1     --       core clock, 400 MHz target
``i_rst_n``      in  1     async    core reset request, active low
``i_test_en``    in  1     static   scan test: bypasses the three reset synchronizers
================ === ===== ======== ==================================================

APB4 subordinate (register window, 4 KiB)

================ === ===== ======== ==================================================
port             dir width domain   function
================ === ===== ======== ==================================================
``i_pclk``       in  1     --       APB clock, 100 MHz target
``i_presetn``    in  1     async    APB reset request, active low
``i_psel``       in  1     APB      PSEL
``i_penable``    in  1     APB      PENABLE
``i_pwrite``     in  1     APB      PWRITE
``i_paddr``      in  12    APB      PADDR, byte address inside the window
``i_pwdata``     in  32    APB      PWDATA
``i_pstrb``      in  4     APB      PSTRB (write byte strobes)
``i_pprot``      in  3     APB      PPROT, accepted and ignored
``o_prdata``     out 32    APB      PRDATA
``o_pready``     out 1     APB      PREADY (at least one wait state per transfer)
``o_pslverr``    out 1     APB      PSLVERR
================ === ===== ======== ==================================================

AXI4 manager with AXI5 poison (core clock)

==================== === ======= ====== ==============================================
port                 dir width   domain function
==================== === ======= ====== ==============================================
``o_axi_awvalid``    out 1       core   AWVALID
``i_axi_awready``    in  1       core   AWREADY
``o_axi_awid``       out 4       core   AWID (see IDs per stream)
``o_axi_awaddr``     out 40      core   AWADDR
``o_axi_awlen``      out 8       core   AWLEN, at most 15
``o_axi_awsize``     out 3       core   AWSIZE, always the full beat (5 / 3)
``o_axi_awburst``    out 2       core   AWBURST, always INCR (01)
``o_axi_awcache``    out 4       core   AWCACHE, constant 0011
``o_axi_awprot``     out 3       core   AWPROT, constant 000
``o_axi_wvalid``     out 1       core   WVALID
``i_axi_wready``     in  1       core   WREADY
``o_axi_wdata``      out 256/64  core   WDATA
``o_axi_wstrb``      out 32/8    core   WSTRB
``o_axi_wlast``      out 1       core   WLAST
``o_axi_wpoison``    out 4/1     core   WPOISON, one bit per 64 data bits
``i_axi_bvalid``     in  1       core   BVALID
``o_axi_bready``     out 1       core   BREADY
``i_axi_bid``        in  4       core   BID
``i_axi_bresp``      in  2       core   BRESP
``o_axi_arvalid``    out 1       core   ARVALID
``i_axi_arready``    in  1       core   ARREADY
``o_axi_arid``       out 4       core   ARID
``o_axi_araddr``     out 40      core   ARADDR
``o_axi_arlen``      out 8       core   ARLEN, at most 15
``o_axi_arsize``     out 3       core   ARSIZE, always the full beat (5 / 3)
``o_axi_arburst``    out 2       core   ARBURST, always INCR (01)
``o_axi_arcache``    out 4       core   ARCACHE, constant 0011
``o_axi_arprot``     out 3       core   ARPROT, constant 000
``i_axi_rvalid``     in  1       core   RVALID
``o_axi_rready``     out 1       core   RREADY, constant high
``i_axi_rid``        in  4       core   RID
``i_axi_rdata``      in  256/64  core   RDATA
``i_axi_rresp``      in  2       core   RRESP
``i_axi_rlast``      in  1       core   RLAST
``i_axi_rpoison``    in  4/1     core   RPOISON, one bit per 64 data bits
==================== === ======= ====== ==============================================

The manager has no AxLOCK, AxQOS, AxREGION or user signals: every access is a normal,
non-exclusive access. An interconnect port that has them takes constants.

Interrupts (core clock, level, active high)

================ === ===== ====== ====================================================
port             dir width domain function
================ === ===== ====== ====================================================
``o_irq_done``   out 1     core   ``(DONE & DONE_EN) | (CMD_ERR & CMD_ERR_EN)``
``o_irq_ce``     out 1     core   ``CE & CE_EN`` (corrected-error threshold)
``o_irq_fatal``  out 1     core   ``FATAL & FATAL_EN`` (reset needed)
================ === ===== ====== ====================================================

Each interrupt output is an AND (and, for ``o_irq_done``, an OR) of IRQ_STATUS and
IRQ_ENABLE register bits in the core domain, not a single flop; an interrupt controller
on another clock synchronizes it. Software clears a level by writing one to its
IRQ_STATUS bit.

Clocks and resets
-----------------

Clock domains
~~~~~~~~~~~~~

Two clocks, asynchronous to each other: the core clock ``i_clk`` (400 MHz target on
ASAP7) and the APB clock ``i_pclk`` (100 MHz target). The APB front end
(``ri_ras_apb``), the APB sides of the two handshake synchronizers and the APB half of
their reset logic run on ``i_pclk``; everything else, including the register file, the
AXI manager and the interrupt outputs, runs on ``i_clk``. The only crossings are inside
``ri_ras_top``: a request ``ri_hs_cdc`` (APB to core, 49 bits: address, direction, data,
strobes), a response ``ri_hs_cdc`` (core to APB, 33 bits: read data, error), the core
reset brought into the APB domain by ``ri_reset_cross`` (``u_ras.u_core_rst_p``), and the
two-bit code of the link-reset handshake, one ``ri_sync`` each way (``u_ras.u_lnk_code_c``,
``u_ras.u_lnk_echo_p``; the code changes one bit at a time but for one step, Reset). No clock ratio is required by the logic; a slower core clock only
lengthens the APB wait states (about four APB wait states at 400 / 100 MHz). The block
generates no clock; its only derived clocks are the gated clocks of the clock-gate wrapper
(see Clock gating).

Reset
~~~~~

Every reset flop of the design, apart from the capture flops of the reset synchronizers,
takes a synchronous active-low reset. Control state is reset; datapath registers (with
enables) and RAM contents are not and start unknown. The reset inputs are requests: each
goes through ``ri_reset_sync`` (two stages, asynchronous assertion, synchronous release),
so they may be driven asynchronously.

=========================== =========== ================= ===============================
instance                    clock       request           use
=========================== =========== ================= ===============================
``u_rst_core``              ``i_clk``   ``i_rst_n``       resets every core-domain flop
``u_rst_apb``               ``i_pclk``  ``i_presetn``     resets the APB front end
``u_ras.u_core_rst_p``      ``i_pclk``  core reset        core reset as an APB-domain
(``ri_reset_cross``)                    (synchronized)    level: starts a link reset,
                                                          makes waiting transfers fail
=========================== =========== ================= ===============================

* Assertion: the synchronized reset falls as soon as the request falls, with no clock.
  Because the domain's flops take it synchronously, the clock must run while the reset
  is released: the synchronized reset stays low for two clock edges after the request
  rises, and every flop takes its reset value on those edges. AXI and APB valid outputs
  therefore go low at the first core (APB) clock edge in reset, and the interrupt outputs
  go low with the register file.
* One domain's reset enters the other domain's logic only through flops of that domain.
  The core reset reaches the APB domain through ``ri_reset_cross``: the capture flops of
  its ``ri_reset_sync`` clear asynchronously, so a core reset pulse shorter than an APB
  cycle is still caught, and two APB flops follow, so the result changes only on APB
  edges (low 2-3 APB edges after the core reset falls, high 4-5 edges after it rises).
  The APB reset reaches the core domain only as the link-reset code (APB flops through a
  two-flop ``ri_sync``), which keeps requesting the link reset until the core side has
  echoed it, so no pulse can be missed at any clock ratio. These capture flops are the only
  asynchronous use of a reset.
* Link reset of the two CDCs: either reset starts one, run by a handshake between the
  APB side (a state machine in ``ri_ras_top`` whose state is a two-bit code sent to the
  core side) and the core side, which echoes the code it sees. The destination side of
  each CDC enters reset before its source side: the request CDC's core side when the
  core side sees the request code, its APB side once the core side has echoed it; the
  response CDC's APB side when the request code is sent, its core side when the core
  side sees it. The core side leaves reset when it sees the release code; the APB sides
  leave reset, and the APB front end may issue accesses again, only after the core side
  has echoed that. Each ordering step waits for the echo of the current code, and an
  echo of an earlier code is never taken for it, so the order holds at every clock
  ratio, with any synchronizer stage resolving a cycle late, and for resets arriving in
  any state of the handshake.
  While the core side is in link reset the register file takes and executes no access
  and drops a taken one. With both clocks at 400 / 100 MHz a link reset ends about ten
  APB cycles after the last reset is released; a transfer that starts meanwhile waits
  for it.
* Order: none is required. Either reset may be asserted alone or both together, and they
  may be released in any order. At power-up both must be low together, with both
  clocks running, for at least five APB cycles plus four core cycles (nine cycles of the
  slower clock): while the APB side sees both resets low it sends the link-reset request
  code, and in that time the code reaches the core side and its echo returns through
  the synchronizers, a stage resolving late included. The link's state is
  defined from then on (its flops start unknown), and afterwards a reset of either
  domain, at any moment, keeps the handshake consistent.
* Core reset alone clears the register file (ring set-up, enables, counters, first-error
  capture, interrupt status), the queue and all command state, and starts a link reset.
  The register file takes no access from the core reset until the link reset that
  follows it has reached the core side (which, with a slow core clock, may be before the
  core reset is released), so an access issued before the APB side saw the core reset is
  dropped, not executed after it.
* APB reset alone clears only the APB front end and starts a link reset; register values
  are kept. An access cut off by the APB reset (the APB manager is reset with it) is
  either executed before the link reset reaches the core side or dropped; its response
  is dropped in both cases, so no access taken before the reset answers a transfer after
  it.
* APB access during core reset: a transfer that starts while the core domain is in reset,
  or whose core side goes into reset while it waits, completes with PSLVERR and PRDATA
  zero (two APB cycles when the core is already in reset, a few more when the reset comes
  while the transfer waits). A write has no effect. No transfer hangs on a core reset.
  For a few APB cycles after the core reset is released (the release of
  ``u_ras.u_core_rst_p``, four to five APB edges) a new transfer may still get PSLVERR;
  software that starts right after reset should retry the ID read (the driver's
  ``ri_npu_init`` returns ``RI_E_ID`` in that case).
* AXI traffic across a core reset: the block forgets its outstanding transactions at
  reset and expects no response for them afterwards (an assertion checks that no R beat
  or B response arrives for an ID with nothing outstanding, and the outstanding counters
  would underflow). The AXI subordinate side must therefore be reset together with the
  core domain, or drained before the core reset is released. The reset-under-traffic tests
  reset the AXI memory model with the core reset.
* If the core clock stops while the core domain is out of reset, an APB transfer (and a
  link reset) waits for it without a time limit and completes when the clock runs again.
  The assertion ``u_ras.a_apb_no_hang`` bounds the wait in rounds in which both clocks
  have had an edge, so a stopped clock never fires it.

Scan test enable
~~~~~~~~~~~~~~~~

``i_test_en`` is connected to the three reset synchronizers (``u_rst_core``,
``u_rst_apb`` and the capture stage of ``u_ras.u_core_rst_p``) and forces every
clock-gate wrapper open. While it is high each synchronizer passes its request straight
through, so the scan controller drives the resets of both domains from ``i_rst_n`` and
``i_presetn``; the link-reset state and the synchronizer flops behind the capture stage
are ordinary flops of their domain. It must be low in functional operation; the SDC
treats it as static (false path). No scan chains are inserted by anything in the
repository.

AXI manager
-----------

IDs per stream
~~~~~~~~~~~~~~

================== === ======= ========================================================
stream             ID  channel outstanding limit (Vision-inference / Sensor-hub)
================== === ======= ========================================================
descriptor fetch   0   read    16 / 2, also bounded by the queue room and the 16-beat
                               fetch return buffer
completion record  1   write   one record at a time (the next after the previous B)
DMA load 0         2   read    16 / 2
DMA load 1         3   read    16 / 2
DMA store          4   write   16 / 2
================== === ======= ========================================================

Totals: at most 32 / 4 reads and 16 / 2 writes outstanding, counted from the AR/AW grant
to the last R beat / the B response. IDs 5 to 15 are never used. DMA load bursts
alternate between IDs 2 and 3.

Burst properties
~~~~~~~~~~~~~~~~

* Every burst is INCR with full-width beats (AxSIZE = ``log2(WORD_BITS/8)``) and at most
  16 beats. No burst crosses a 4 KiB boundary (checked by assertions on the issued
  bursts).
* Every burst address is aligned to the beat: descriptor fetches are 64-byte aligned,
  64 bytes each (2 beats Vision-inference, 8 Sensor-hub); completion records are
  32-byte aligned, 32 bytes each (1 beat / 4 beats).
* DMA transfers of any byte alignment are carried as beat-aligned bursts. Stores mark the
  bytes outside the row with WSTRB low. Loads read whole beats, so up to
  ``WORD_BITS/8 - 1`` bytes before and after each row are read (never written); address
  ranges that must not be read need their own beat alignment.
* AxCACHE is 0011 (normal, non-cacheable, bufferable) and AxPROT 000 (unprivileged,
  secure, data) for every access; neither is programmable.

Handshakes and ordering
~~~~~~~~~~~~~~~~~~~~~~~

* ARVALID and AWVALID are held with a stable payload until ready. WVALID of a burst
  never rises before that burst's AWVALID, but the block does not wait for AWREADY before
  offering W beats; a subordinate may accept W before or after AW.
* W data follows AW order strictly (store and completion bursts share the W channel in
  the order of their AW).
* RREADY is constant high: every read reserves its buffer space before its AR, so R is
  never backpressured. BREADY is low only while the one-entry completion response buffer
  is full.
* Read data of different IDs may return interleaved and out of order; write responses of
  different IDs may return in any order. Within one ID the interconnect must keep AXI
  order (the reorder buffer places beats by their position in the ID's burst order).
* Commands complete in order and a completion record is written only after every write
  of its command has its B response, so software sees the output data in memory before it
  sees the record (as far as the interconnect makes a B response mean that the write is
  visible).

Errors and poison
~~~~~~~~~~~~~~~~~

* RRESP SLVERR or DECERR poisons every 64-bit lane of the beat; RPOISON poisons its lanes.
  The data of such a beat is still stored. A descriptor fetch with a bus error or poison
  gets a completion record with status ABORTED.
* BRESP SLVERR or DECERR on a store aborts the command (class WR_BUS); on a completion
  record it is reported and the consumer index still advances.
* EXOKAY is treated as OKAY (the block never issues exclusive accesses).
* WPOISON carries the poison stored with the data in the scratchpad: one bit per 64-bit
  lane of each store beat; it is zero on completion records.
* An interconnect without poison signals ties ``i_axi_rpoison`` low and leaves
  ``o_axi_wpoison`` open; poison from ECC errors and bus errors then stops at the block
  boundary (the completion record still counts poisoned lanes).
* A read-response watchdog and a write-response watchdog (WDOG_RD, WDOG_WR, core cycles,
  reset 4096) fail a command whose responses stop; an abort drain that exceeds
  DRAIN_LIMIT raises the fatal interrupt. Late responses to aborted reads are accepted and
  dropped, so the interconnect must still complete every transaction it accepted.

Memory macros
-------------

Every RAM of the design is an instance of one of two wrappers in ``rtl/common``:
``ri_ram_1p`` (single port) and ``ri_ram_1r1w`` (one read and one write port, one clock).
The contract, from the wrapper headers:

* synchronous, one clock, read data one cycle after the read enable, held on ``o_rdata``
  until the next read;
* no reset, no initial contents, no write mask (each 64-bit scratchpad sub-word has its
  own RAM and enable);
* ``ri_ram_1r1w``: a read of the address written in the same cycle returns the old word.

An array of at most 4,096 bits (``MACRO_MIN_BITS``) is flip-flops (``g_flops``). A larger
array (``g_macro``) is tiled from the ASAP7 platform's memory macros: fakeram7 one-port
SRAMs for ``ri_ram_1p``, fakeregfile 1R1W register files for ``ri_ram_1r1w``. The wrapper
picks the candidate macro with the least total Liberty area within four depth tiles, puts
``ceil(WIDTH / bits)`` macros side by side on one enable and address (the fakeregfile
write mask held at all ones), decodes the depth tile from the high address bits (read and
write decoded separately in ``ri_ram_1r1w``) and selects the read data with the
registered tile of the last read. The scratchpad's per-sub-word write enables come from
its one wrapper per sub-word, so the one-port macros need no mask. The RAM-wrapper section
of the common-cells chapter gives the rules in full.

Macro behaviour and models: ``rtl/common/macros`` holds one behavioural model per
candidate macro, named after it and listed in ``rtl/common/common.f``, so every
simulation (unit and top-level tests) runs the tiling. The models are written from the
pin lists of the macros' LEF and Liberty views (fakeram7: ``clk``, ``ce_in``, ``we_in``,
``addr_in``, ``wd_in``, ``rd_out``; fakeregfile: ``rclk``, ``ren_in``, ``raddr_in``,
``rdata_out``, ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``) and the
Liberty clock-to-output arc (218 ps, a one-cycle read). The views do not say what the
output does between reads or what a same-edge read of the word being written returns; the
models assume the output holds and the read returns the old word, which is what the
wrapper contract needs. A memory that behaves otherwise needs a hold register or an
old-word bypass inside the wrapper. The platform's own Verilog files for these macros are
not used: the fakeregfile ones carry the one-port pin list, and all of them OR the write
data into the stored word. Synthesis black-boxes the models and takes the Liberty and
LEF views (``ADDITIONAL_LIBS``, ``ADDITIONAL_LEFS`` in ``syn/config.mk``, every
candidate macro listed).

RAM instances, as count x depth x width (1P one port, 1R1W one read and one write port),
and the macros of each instance; ``flops`` marks an array of at most 4,096 bits:

============ ========================================= ==== ================== =================
memory       instance (under ``ri_npu_top``)           type Vision-inference   Sensor-hub
============ ========================================= ==== ================== =================
scratchpad   ``u_spm.g_bank[b].u_bank.g_ram[s].u_ram`` 1P   64 x 2048 x 73;    4 x 1024 x 73;
                                                            1 x 2 fakeram7     4 x 3 fakeram7
                                                            2048x39            256x32
accumulator  ``u_acc.u_mem.g_bank[b].g_row[r].u_ram``  1R1W 8 x 128 x 640;     8 x 32 x 160;
                                                            1 x 10 fakeregfile 1 x 4 fakeregfile
                                                            128x64             32x46
reorder buf. ``u_dma.u_ld.u_rob.u_ram``                1R1W 1 x 256 x 260;     1 x 64 x 65;
                                                            2 x 5 fakeregfile  2 x 2 fakeregfile
                                                            128x64             32x46
desc. queue  ``u_cp.u_dq.u_ram``                       1R1W 1 x 16 x 531;      1 x 4 x 531 flops
                                                            1 x 12 fakeregfile
                                                            32x46
cursor base  ``u_wsd.u_walker.u_base_ram``             1R1W 1 x 128 x 80;      1 x 32 x 80 flops
                                                            1 x 2 fakeregfile
                                                            128x64
cursor work  ``u_wsd.u_walker.u_work_ram``             1R1W 1 x 128 x 56;      1 x 32 x 56 flops
                                                            1 x 1 fakeregfile
                                                            128x64
first column ``u_wsd.u_walker.u_col0_ram``             1R1W 1 x 128 x 16 flops 1 x 32 x 16 flops
============ ========================================= ==== ================== =================

Macros per instance are written depth tiles x width tiles. Totals: Vision-inference 128
fakeram7_2048x39, 93 fakeregfile_128x64 and 12 fakeregfile_32x46; Sensor-hub 48
fakeram7_256x32 and 36 fakeregfile_32x46.

* Scratchpad: one RAM per bank and 64-bit sub-word, codeword {check[7:0], poison,
  data[63:0]}; a read or full sub-word write per bank per cycle, partial writes are
  read-modify-written by the bank controller.
* Accumulator: two ping-pong banks of four RAMs (one per accumulator row), each word the
  ``NUM_LANES`` lanes of 40 bits {check[6:0], poison, data[31:0]}. The read-modify-write
  pipeline reads and writes a bank in the same cycle, so the accumulator needs the 1R1W
  macros; no one-port banking applies.
* Reorder buffer: one beat {poison, data} per entry, written by the R channel and read by
  the drain in the same cycle, so it too stays 1R1W (tiled 2 deep at Vision-inference).
* Descriptor queue: 512 descriptor bits, two fetch flags and 17 even-parity bits.
* Weight decoder cursor tables: one entry per accumulator entry (base cursors, working
  cursors, first column index of each block row).

The depths and widths follow from the configuration: scratchpad depth
``SPM_BYTES / (WORD_BITS/8) / SPM_BANKS``; accumulator depth ``acc_entries()`` and width
``NUM_LANES x 40``; reorder buffer ``ROB_BEATS x (WORD_BITS + WORD_BITS/64)``; decoder
cursors one entry per accumulator entry.

Other storage is flip-flops outside the RAM wrappers, chiefly the ``ri_fifo`` instances
(first-word fall-through, read from flops in the same cycle), the activation window
registers and the scheduler and array pipelines. Three arrays outside the wrappers exceed
the flow's 4,096-bit memory guard at Vision-inference and are flip-flops by design: the
scheduler's tile queue (16 x 343, read several entries at a time), the DMA store W buffer
``u_dma.u_st.u_wbuf`` (32 x 292) and the descriptor-fetch return buffer
``u_dma.u_axi_rd.u_fetch_buf`` (16 x 263). ``syn/config.mk`` raises the guard for the
scheduler (8,192 bits), the DMA engine (9,344 bits), the weight decoder's metadata buffers
(6,144 bits) and the post-processor's stage registers, each with the reason; the whole
block's glue (units black-boxed) keeps the 4,096-bit guard.

Clock gating
------------

``ri_clk_gate`` is the clock-gate wrapper. In simulation, lint and the elaboration check
it is a latch, transparent while ``i_clk`` is low, that captures ``i_en || i_test_en``,
and the gated clock is ``i_clk`` AND the latch; ``lint/elab.tcl`` accepts that latch as
the only intended one. With ``RI_ASAP7_CELLS`` defined (``syn/config.mk`` sets it for the
flow's slang front end; ``SYNTHESIS`` alone does not select it, because Yosys defines
that for every read, the elaboration check included) the body is the ASAP7 integrated
clock-gating cell ``ICGx1_ASAP7_75t_R`` (``CLK``, ``ENA`` = ``i_en``, ``SE`` =
``i_test_en``, ``GCLK``). The MAC array, the accumulator, the
activation window and the post-processor instantiate it. The timer propagates
``core_clk`` through the cell to the gated registers and checks ``i_en`` and
``i_test_en`` against the rising edge of ``i_clk`` at the cell's enable pins; ``make
synth`` reports the number of clock-gate cells, the worst slack at their enable pins and
the registers left without a clock (a run with one fails). The SDC needs no clock-gating
statement for this.

Technology mapping points
-------------------------

=================== ============================ =========================================
wrapper             instances                    replace with
=================== ============================ =========================================
``ri_ram_1p``       scratchpad sub-words         done: fakeram7 tiling in ``g_macro``;
                                                 a real SRAM replaces the macro models
``ri_ram_1r1w``     accumulator, reorder buffer, done: fakeregfile tiling in
                    queue, decoder cursors       ``g_macro``; a real register file
                                                 replaces the macro models
``ri_reset_sync``   three: ``u_rst_core``,       a library reset synchronizer if the flow
                    ``u_rst_apb``,               has one; the behavioural model is a
                    ``u_ras.u_core_rst_p.        two-flop chain with asynchronous clear
                    u_capture``
``ri_sync``         ``u_ras.u_core_rst_p.        a library synchronizer cell; the model is
                    u_sync``, ``u_ras.           a two-flop chain
                    u_apb_rst_s``, ``u_ras.
                    u_lnk_code_c``, ``u_ras.
                    u_lnk_echo_p`` and two per
                    ``ri_hs_cdc``
``ri_clk_gate``     MAC array, accumulator,      done: ``ICGx1_ASAP7_75t_R`` under
                    window, post-processor       ``RI_ASAP7_CELLS``; another library's
                                                 integrated clock-gating cell
=================== ============================ =========================================

A replacement keeps the port list and the latency of the wrapper it replaces; the unit
tests of ``dv/unit/common`` check the wrappers' behaviour and can be rerun against it.

Timing constraints
------------------

``syn/ri_npu.sdc`` constrains ``ri_npu_top`` (and ``ri_ras_top`` alone in ``make
synth``, which has the same clock, reset and APB ports) in ASAP7 units (picoseconds):

* ``core_clk`` on ``i_clk``, period 2500 (400 MHz); ``apb_clk`` on ``i_pclk``, period
  10000 (100 MHz).
* ``set_clock_groups -asynchronous`` between the two: every crossing goes through the
  common cells (reset synchronizers, ``ri_sync``, ``ri_hs_cdc``), so no path between the
  domains is timed.
* Input and output delays of 30 % of the period as the maximum and 0 as the minimum: APB
  inputs and outputs against ``apb_clk``, every other data port against ``core_clk``. The
  minimum lets an input change at the clock edge at the port and asks an output to hold
  past it, so every port path is hold-checked.
* ``i_rst_n``, ``i_test_en`` (``core_clk``) and ``i_presetn`` (``apb_clk``) get the same
  input delays and a false path: the resets are synchronized inside the block and the test
  enable is static. The synchronized resets, from the synchronizer flops to every flop of
  their domain, are ordinary timed paths.

Not in the file, to be added by the integrator's flow: clock uncertainty, transition and
latency, input driving cells and output loads, and any bound on the crossing buses. The
``ri_hs_cdc`` data bus is held stable from at least two destination cycles before its
synchronized valid until the acknowledge returns; the asynchronous clock groups leave its
delay unconstrained, so a flow that wants a bound adds a ``set_max_delay`` (for example
one destination period) on the paths from the CDC source registers.

Synthesis (make synth)
----------------------

``make synth`` runs ``syn/run_synth.sh`` (needs ``FLOW_HOME``, the OpenROAD flow scripts;
``NUM_CORES``, default 2; work folder ``build/synth`` or ``RI_SYN_WORK``; ``make synth
SYN_JOBS=n`` or ``--jobs n`` runs up to ``n`` unit runs at once, about 4 GB of memory each
at Vision-inference, and the whole-block runs after them). A unit run is
the stock flow's synthesis step on the asap7 platform with ``syn/config.mk`` (slang
front end, memory macros from ``ADDITIONAL_LEFS`` / ``ADDITIONAL_LIBS``), up to the Yosys
netlist, then OpenROAD (``syn/ri_unit_sta.tcl``) at the WC corner: ideal clocks, no wire
parasitics (the netlist is not placed, so the slack is optimistic by the wire delay),
every memory macro timed through its Liberty arcs. The unit is timed twice: as
synthesized (raw) and after the resizer's electrical repair (``repair_design``: the
Liberty's slew, capacitance and fanout limits, which the layout flow applies before
placement; no timing-driven change). The technology mapper sees a net into many macro
pins as one output with one pin load, so it leaves such nets on small drivers (an
``INVx1`` on the accumulator's write address into its macros, for example); the repair
sizes them, and the repaired netlist is the one that is
timed, kept (``1_2_repaired.v``) and linked into the whole block.

* The whole block is synthesized hierarchically, because a flat Vision-inference run
  does not fit the machine's memory (the kernel stopped Yosys in technology mapping):
  the flow synthesizes ``ri_npu_top`` with the ten units as black boxes
  (``SYNTH_BLACKBOXES``: the glue logic and the reset synchronizers), and OpenSTA links
  that netlist with the ten repaired unit netlists of the same configuration (each
  module renamed from ``ri_syn_<unit>`` to ``ri_<unit>_top``; the glue's black-box
  instances lose their parameter values, which OpenSTA does not read) and times it with
  ``syn/ri_npu.sdc``. Every path between units is timed through the units' own gates. A
  warning while the netlists are read and linked (an unknown port, a width mismatch)
  fails the run. The glue netlist is not repaired.
* Runs, by default in this order: every unit (``mac bsch awin wsd cp dma vpp acc spm
  ras``) at Sensor-hub, the whole Sensor-hub block, every unit at Vision-inference, the
  whole Vision-inference block. ``bash syn/run_synth.sh unit:config ...`` runs a subset
  (``top`` is the whole block; config 0 Vision-inference, 1 Sensor-hub); ``top:c`` needs
  the ten unit runs of configuration ``c`` in the work folder, none of whose sources (the
  unit's folder, ``rtl/pkg``, ``rtl/common``, its wrapper, ``syn/config.mk``) changed
  after its synthesis started, and fails otherwise. ``--timing-only`` times the netlists
  of an earlier run again (with the same age check).
* Tops and constraints: a unit's top is its wrapper ``syn/wrap/ri_syn_<unit>.sv`` (the
  unit's ports, no logic) with ``syn/ri_unit.sdc`` (400 MHz ``core_clk``, 30 % of the
  period as maximum and 0 as minimum input and output delay on every port, ``i_rst_n``
  false path, because it is
  one unbuffered net before layout); ``ras`` and the whole block (``ri_npu_top``, CONFIG
  0 or 1) take ``syn/ri_npu.sdc`` (core and APB clocks, see Timing constraints).
* Report: ``summary.txt`` gives per run the cell count of the timed netlist (a macro
  counts as one cell), the macro count, the area (um2, macros included, from the flow's
  synthesis statistics; for the whole block the glue plus the ten units), the raw worst
  setup slack of a unit, the worst setup slack of the timed netlist over all paths and
  over register-to-register paths, the worst path's logic depth, largest fanout, start
  and end point, and the clock-gate cells (``ri_clk_gate``, see Clock gating) with the
  worst slack at their enable pins. A register without a clock fails the run. For the
  whole block the timing log also lists the worst path through each unit's inputs
  (``RI_UNIT_IN``).
* Unit boundaries: for every unit, the timer lists the combinational paths from an input
  port to an output port (fan-in of each output bit through combinational arcs, reduced to
  pairs of port names, with the worst slack of each pair) into ``iopaths.txt``, and the
  run fails on a pair that ``syn/io_paths_allowed.txt`` does not list. That file holds the
  paths the interfaces chapter allows, one per line with its reason: today the
  scratchpad's ``o_req_ready`` from ``i_req_valid`` and ``i_req_addr`` (bank arbitration),
  ``i_csr`` (the starvation limit), ``i_req_we`` and ``i_req_wstrb`` (a request that reads
  the RAM is granted only while its bank's error queue has room).
* Exit status: 1 when a step fails or a report line is missing, 2 when a timed netlist
  has negative setup slack (all paths, register to register, or clock-gate enables) or a
  unit has a path that is not allowed, 0 otherwise.

The flow refuses an inferred memory above ``SYNTH_MEMORY_MAX_BITS`` (4,096 bits); every
RAM wrapper above that size is a macro tiling (Memory macros), and ``syn/config.mk``
raises the limit only for the flip-flop arrays named there (scheduler tile queue, DMA
FIFOs), each with its reason.

Results: (README, synthesis table); the failing and the missing runs: README, Known
issues. Cells are those of the timed netlist and count each memory macro as one cell; the
area is the synthesized area with the macros; the slack is that after the electrical
repair, over all paths and over register-to-register paths. ``syn/io_paths_allowed.txt``
allows input-to-output paths only into the scratchpad's ``o_req_ready`` (from
``i_req_valid``, ``i_req_addr``, ``i_csr``, ``i_req_we`` and ``i_req_wstrb``), so every
passing unit run has no other.

Worst paths after the repair, from the timing logs (``<unit>_<config>_sta.log``; logic
levels in brackets), of the runs of the README's table for this tree. Sensor-hub: mac from
the stage-1 BF16 mode bit ``bf16_r`` into a cell's stage-2 product register ``mul_r``
(29); bsch from the tile queue's read pointer ``rptr_r`` into ``o_tile_ready`` (35);
awin from ``i_layer`` into the walker's ``r_jreal_r`` (16); wsd from the metadata read
data ``i_meta_rsp_data`` into the error output register ``o_err`` (28); cp from the
register fields ``i_csr`` into the record sequencer's ``fr_r`` (23); dma from ``i_abort``
into the store result register (22); vpp inside a lane's activation-table adder, from
the table multiplier's output register into ``sum_q`` (45); acc inside a lane slice's INT4
fold adder, from the fold decode stage's clock gate into its first-stage register
``sum_q`` (46); spm from ``i_req_valid`` through the bank select and the arbiter into
``o_req_ready`` (16); ras from ``i_cp_sts`` into a barrier-wait counter ``o_bar`` (9).
Vision-inference: mac from the stage-1 FP8 mode bit ``fp8_r`` into a cell's ``mul_r``
(37); bsch from ``rptr_r`` into ``o_tile_ready`` (52); cp from ``i_csr`` into the
completion writer's ``o_aw_addr`` (26); the release runs: vpp inside a lane's
activation-table adder, from the segment offset register into ``sum_q`` (52), spm from
``i_req_valid`` into ``o_req_ready`` (19). The other Vision-inference rows are runs of
the earlier RTL (README, synthesis table).

The whole Sensor-hub block (``top:1``, the glue and the ten repaired unit netlists):
cells, macros, area, core-clock and APB-clock slack and the clock-gate enables: README,
synthesis table and the paragraph under it. Its macros are 63 fakeregfile_64x64 (48 in
the accumulator, 9 in the command processor, 4 in the decoder, 2 in the DMA engine), 2
fakeregfile_32x46 in the decoder and 8 fakeram7_2048x39 in the scratchpad. In the release
run the worst core-clock path is the accumulator's INT4 fold adder (the unit run's path),
the worst APB-clock path runs from the register block's APB state into ``o_pslverr``, and
the worst path through each unit's inputs (``RI_UNIT_IN``) is: vpp +741.8 (a scratchpad
bank's response register into the pooling reader's ``ky_r``), spm +839.9 (the decoder's
read-request register through the scratchpad's grant into the pooling reader), wsd
+968.4 (the scratchpad's response bank register into ``o_err``), acc +1006.7 (the MAC
array's ``bf16_r`` into a lane's reduction output ``o_sum``), bsch +1229.6 (from the
decoder's tile-queue read pointer), cp +1244.0 (the register block's drain state into the
error writer's ``wr_addr_r``), dma +1259.9 (``i_axi_awready`` into the store row
generator's ``plane_idx_r``), awin +1384.0 (a scratchpad bank register into the walker's
``rq_tail_r``), ras +1662.7 (the command processor's state into a busy counter), mac
+2006.9 ps (the scheduler's ``vld_r`` into a cell's ``o_act_r``). Sensor-hub is above the
40,000 cells up to which its layout runs whole, so ``make pnr`` runs it unit by unit
(Place and route).

The whole Vision-inference block (``top:0``) needs the ten Vision-inference unit
netlists; its figures: (README, synthesis table), and README, Known issues.

The flow flattens each unit, so the unit runs give no breakdown inside a unit; the
post-processor chapter (Area and timing) gives one from runs of earlier RTL.

Place and route (make pnr)
--------------------------

``make pnr`` runs ``syn/run_pnr.sh``, then ``make gls``. Sensor-hub, the smallest
configuration, is above 40,000 cells as a whole (README, synthesis table), so it is laid
out unit by unit. Every unit takes one flow configuration, ``syn/pnr.mk`` (it includes
``syn/config.mk``: the same sources, defines, macros and WC/BC corners; it adds the
floorplan, 40 % utilization, 50 % for the scratchpad, a 20 ps hold margin and, through
``syn/pnr_repair.tcl``, a timing-repair buffer allowance of 50 % of the instances, each
with its reason), and one constraint file, ``syn/ri_unit_pnr.sdc`` (400 MHz core clock, the
100 MHz APB clock on ``ras``, 30 % of the period as the maximum and 0 as the minimum delay
on every port, the resets timed; the one exception is the asynchronous clock group of
``ras``, whose crossings all go through the common cells). With the zero minimum the hold
check of a unit's input assumes its data may change at the clock edge at the port. A path
from another unit is then covered as long as the capturing unit's clock pin lags the
launching unit's by less than the launching unit's own clock-tree delay plus one flop's
clock-to-output delay; the unit-by-unit layout checks no path between units beyond that
(the block-level clock tree is the integrator's). Each unit goes through the stock OpenROAD flow from synthesis to the
finish report (the GDS merge is not run). The script checks from the flow's own logs and
reports that the flow's ``check_setup`` finds no unconstrained port or register, that the
route step's unrouted-net check passed, that the router reports 0 DRC violations, and that
the worst setup and hold slack of the routed, extracted design are >= 0 over WC and BC;
it writes ``build/pnr/summary.txt`` and exits 0 only when every unit asked passes
(``--check-only`` checks finished runs again).

Results: (README, layout table); the hold-repair buffers, the scratchpad's stopped run
and the units not run: README, Measured results and Known issues. The layout runs
synthesize each unit again in ``build/pnr``; ``make gls`` checks the whole-block netlist
of ``make synth``.

Gate-level checks (make gls)
----------------------------

``make gls`` (``syn/run_gls.sh``) checks the Sensor-hub netlist of the whole-block run of
``make synth`` (glue netlist and ten unit netlists after electrical repair). It fails when
a netlist file is missing or older than its sources.

Reset from unknown state (Icarus): ``dv/gls/ri_gls_reset_tb.sv`` runs the netlist with the
platform's ASAP7 cell models and the memory macro models, no register or macro word
initialized, idle AXI inputs, in two scenarios (``+SCENARIO=``): ``together``, 400 MHz core
and 100 MHz APB clocks, both resets low for 32 core cycles and released together; and
``staggered``, 400 and 300 MHz from 0.2 ns, ``i_rst_n`` released after 11 core cycles and
``i_presetn`` after 14 APB cycles. From the second APB edge in reset ``o_pready`` and
``o_pslverr`` must be 0 or 1; from 17 core cycles after the release every valid, ready,
last and interrupt output must be 0 or 1, and the AXI address fields and write strobes
must be known while their valid is high. Then 92 APB transfers (reset values, read-backs
of every field width, byte strobes, refused accesses, write-one-to-clear) must each
complete within 128 APB cycles with the PSLVERR and, on reads, the known PRDATA the
register chapter gives. Both scenarios must pass.

One top-level test (Verilator): ``conv1x1_s`` runs in ``ri_tb_top`` unchanged, expected
values from the reference model, with the gate-level shell ``dv/gls/ri_npu_top.sv`` in
place of the RTL top. Cell functions come from the Liberty files and the clock-gate cell
from its Verilog model; every register starts random. Seven units are built as separate
libraries, because one build of the whole netlist needs more memory than the machine has.
The scrubber's grant and the weight decoder's tile-cut strobe have no net in the netlist,
so ``err_race_scrub`` and ``err_race_count`` cannot run on it.

Results on the release commit's Sensor-hub netlist (README, Make targets, ``make gls``).
Not covered: X propagation in the Verilator test (two-state), timing annotation
(zero-delay) and the routed netlist.

``dv/gls/run_audit.sh`` (not in a make target or CI) runs the same reset bench on a
flattened single-bit Yosys netlist of the whole Sensor-hub RTL (enables and synchronous
resets as gates in front of plain flops, pessimistic flop models; about 25 minutes and 5
GB): it passed both scenarios on the RTL of this tree before the decoder's response
counters were given a reset (the last RTL change, found by that audit), and was not run
again after it.

Software bring-up
-----------------

The register map is in the register chapter, the descriptor and completion-record layouts
in the data-formats chapter; ``sw/ri_npu_regs.h`` mirrors both. ``sw/ri_npu_drv.c``
implements the sequence below over caller-supplied 32-bit register accessors; it polls
and has no interrupt handler. Ring memory is written and read byte by byte in
little-endian order; cache maintenance and the barrier between ring stores and the
doorbell write are the caller's.

1. Reset both domains (see Reset) and read ID: 0x52490100. Read CFG0 and CFG1 to find the
   configuration.
2. Write CTRL = 0 (disabled). Program RING_BASE_LO/HI (64-byte aligned), RING_SIZE (log2
   of the entries, 1 to 15; the completion ring has the same number of 32-byte slots),
   CPL_BASE_LO/HI (32-byte aligned).
3. Take the producer index from RING_CONS (0 after reset) and write it to RING_PROD.
4. Clear IRQ_STATUS (write ones), set IRQ_ENABLE. Optionally set ERR_POLICY,
   WDOG_RD/WDOG_WR, DRAIN_LIMIT, CE_THRESH, the scrubber (SCRUB_CTRL, SCRUB_INTV) and
   STARVE_LIMIT; the reset values are usable.
5. Write CTRL = ENABLE, with STOP_ON_ERR if the queue is to stop after an aborted command.
6. Submit: write the 64-byte descriptor into slot ``prod mod 2^RING_SIZE`` (at most
   ``2^RING_SIZE`` descriptors outstanding, counted as ``prod - RING_CONS`` modulo 2^16),
   make the stores visible to the block, then write ``prod + 1`` to RING_PROD: the
   doorbell. The block fetches every descriptor from its fetch index up to RING_PROD.
7. Completion: each descriptor gets a 32-byte record at ``CPL_BASE + 32 * slot``, written
   in ring order after all writes of its command have their responses; RING_CONS then
   advances. Wait for ``o_irq_done`` (descriptors with ``irq_en``, and aborted commands
   when CMD_ERR is enabled) or poll RING_CONS; read the record; write one to the
   IRQ_STATUS bit to clear the level.
8. Errors: a record with status 1 completed with poisoned data; status 2 aborted, with the
   error class, detail and address in the record; the first error since the last
   ERR_CLEAR.CAPTURE is held in ERR_FIRST0..3. With STOP_ON_ERR, STATUS.STOPPED is set after an
   aborted command and CTRL.RESUME restarts the queue. CTRL.SW_ABORT aborts the running
   command. STATUS.FATAL (or ``o_irq_fatal``) means only a core reset recovers; after it
   program the rings again from step 2.

Layers whose activations do not fit the scratchpad run with band streaming
(``ext_io``, data-formats chapter): load the weight image and the parameter records (and
a residual tensor) with DMA commands first, then give the compute command the external
input and output addresses, two input and two output buffers in the scratchpad and the
output rows per band. The descriptor check rejects buffers that overlap, fall outside
the scratchpad or cannot hold a band. Larger bands amortize the memory latency of each
band's load and store; PERF_BAR_IN and PERF_BAR_OUT count the cycles the compute waited
on a load or a store, so software can see which side bounds a layer. Pool commands take
resident operands only.

Build targets
-------------

All targets run from the repository root (``make`` exports ``TMPDIR=/tmp``):

=================== =======================================================================
target              what it runs
=================== =======================================================================
``make lint``       ``lint-verilator``, ``lint-slang``, ``lint-format``, ``lint-sw``
``lint-verilator``  ``verilator --lint-only -Wall lint/verilator_waivers.vlt -f rtl/ri_npu.f
                    --top-module ri_npu_top -GCONFIG=c`` for c = 0 and 1
``lint-slang``      ``slang --quiet -f rtl/ri_npu.f --top ri_npu_top -G CONFIG=c``, c = 0, 1
``lint-format``     ``verible-verilog-syntax``, then ``verible-verilog-format --verify``
                    with ``lint/verible_format.flags``, on every ``rtl/**/*.sv``
``lint-sw``         ``gcc -std=c99 -Wall -Wextra -Werror -pedantic`` on the driver, object
                    in ``build/sw``
``make test``       ``dv/bin/runtests.py``: builds and runs every test of every
                    ``dv/**/tests.list`` with Verilator, into ``build/sim``
``make elab``       ``lint/elab.tcl`` in Yosys (``read_slang``) for c = 0 and 1
``make formal``     ``dv/formal/run_formal.sh``: SymbiYosys proofs, fails on any non-PASS
``make coverage``   ``dv/bin/coverage.py``: RTL line/branch coverage of the top-level tests
``make synth``      ``syn/run_synth.sh``: ASAP7 synthesis and OpenSTA timing of every unit
                    and of the whole block, both configurations, with the unit
                    boundary check (needs ``FLOW_HOME``; see Synthesis)
``make pnr``        ``syn/run_pnr.sh``: ASAP7 placement and routing of every Sensor-hub
                    unit with its checks (needs ``FLOW_HOME``; see Place and route)
``make gls``        ``syn/run_gls.sh``: gate-level checks of the Sensor-hub netlist of
                    ``make synth`` (see Gate-level checks)
``make format``     rewrites the RTL with Verible (changes files)
``make clean``      removes ``build``
``make all``        ``lint``, ``test``, ``elab``, ``formal``
=================== =======================================================================

``make test`` options: ``python3 dv/bin/runtests.py --filter REGEX --jobs N``. A test
list line is ``name top filelist config plusargs`` with config ``vision`` or ``sensor``;
the runner builds once per (top, file list, configuration) with ``verilator --binary
--timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
-O2`` (``+define+RI_CONFIG_SENSOR`` for Sensor-hub), runs every test with
``+verilator+rand+reset+2`` and its ``+SEED``, and passes a test only when its last
``RESULT:`` line is ``RESULT: PASS``. Tests named in the README's known-issues list are
reported but do not fail the run. The onnxruntime cross-check needs Python with
``numpy``, ``onnx`` and ``onnxruntime``.

``make elab`` reads the whole design with ``read_slang``, runs ``hierarchy -check``,
``proc``, asserts that no latch exists outside ``ri_clk_gate``, and runs ``check -assert``
(no combinational loop, undriven or multiply driven net).

Tools used by the targets: Verilator 5, slang, Yosys with ``read_slang``, Verible, gcc,
Python 3, SymbiYosys with Yices and Bitwuzla for ``formal``, the OpenROAD flow scripts and
OpenSTA for ``synth``. The Makefile has no place-and-route or mutation target yet.

Lint waivers
------------

``lint/verilator_waivers.vlt`` holds six waivers, each with its reason in the file:

* ``UNUSEDPARAM`` in ``rtl/pkg``: the packages define constants for every configuration
  and unit, and each build uses part of them.
* ``UNUSEDSIGNAL`` in ``ri_cfg_pkg.sv``: the width helpers take the whole configuration
  struct and read one or two fields.
* ``SYNCASYNCNET`` on ``i_rst_n`` nets: the synchronized core reset is used synchronously
  by every core flop and asynchronously by exactly one flop chain, the APB-domain reset
  synchronizer in ``ri_ras_top``, so that a core reset no APB edge sees still resets the
  register-access crossing.
* ``UNUSEDSIGNAL`` on ``mem_r``, ``rdata_r`` and ``word`` in ``ri_ram_1r1w.sv`` (three
  lines): the word view of the macro branch exists for testbenches that look at the stored
  words, and the design never reads it.

The remaining waivers are ``lint_off`` / ``lint_on`` pairs around single declarations or
port connections in the RTL, each next to a comment with its reason: mostly
``UNUSEDSIGNAL`` on struct inputs of which a unit reads a few fields, ``UNUSED`` on the
MAC-array inputs that only BF16 would use, ``SYNCASYNCNET`` on the core reset inside
``ri_ras_top`` and one ``PINCONNECTEMPTY``. slang runs without waivers; the only exception in the Yosys script is the latch of
``ri_clk_gate``.
