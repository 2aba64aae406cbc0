RAS and registers
=================

``ri_ras_top`` (``rtl/ras``, file list ``rtl/ras/ras.f``) holds the APB4 subordinate, the
clock-domain crossing of register accesses, the register file, the first-error capture,
the corrected-error counters, the injection controls, the performance counters and the
three level interrupts. The register map is in the register chapter.

Structure
---------

============== ========== ===================================================
module         clock      function
============== ========== ===================================================
ri_ras_apb     APB        APB4 transfer state machine, PSLVERR on core reset
ri_hs_cdc x2   both       request (APB to core) and response (core to APB)
ri_ras_regs    core       access register, decode, register file, read
                          multiplexer, interrupt status/enable, pulses
ri_ras_errlog  core       first-error capture, corrected-error counters,
                          threshold and fatal events
ri_ras_perf    core       cycle, busy, completion and barrier-wait counters
ri_ras_pkg     --         access/response structs, field positions, reset values
============== ========== ===================================================

Register access path
--------------------

1. APB domain (``ri_ras_apb``). States IDLE, WAIT, RESP. PSEL in IDLE (the setup phase)
   moves to WAIT. In WAIT the access ``{addr, write, wdata, strb}`` (``ras_req_t``, taken
   from the APB bus, which the manager holds stable for the whole transfer) is offered
   once to the request CDC while the core is out of reset; the response
   ``{rdata, error}`` (``ras_rsp_t``) is then awaited. The response, or a core reset seen
   while waiting, moves to RESP, where PREADY is high with PSLVERR and PRDATA from
   registers; the access phase completes and the state returns to IDLE. PREADY is never
   high in the first cycle of a transfer, so every transfer has at least one wait state.
2. Request CDC (``ri_hs_cdc``, 49 bits). The core side takes the access into a local
   register (``req_r``) so the decode and read multiplexer start from core-domain flops.
3. Core domain (``ri_ras_regs``). The cycle after the access is taken it executes: decode,
   write with byte strobes, read multiplexer, and the response is offered to the response
   CDC in the same cycle. The response CDC is always idle then (one access at a time), and
   the register file offers a response only when it is, so the response never has to be
   held while counters change.
4. Response CDC (``ri_hs_cdc``, 33 bits) back to the APB state machine.

Latency at the reference clocks (400 MHz core, 100 MHz APB): about 4 APB wait states for
a read or a write (measured 4 in simulation at a 4:1 ratio); with a core slower than the
APB clock the wait grows with the two synchronizers of each direction.

Reset and the core-in-reset rule
--------------------------------

Both CDCs are reset on both sides whenever either domain is in reset:

* ``core_rst_p_n`` = core reset through ``ri_reset_sync`` on the APB clock (asynchronous
  assertion, so even a reset pulse shorter than an APB cycle is caught).
* APB side of both CDCs: ``i_presetn && core_rst_p_n``.
* Core side of both CDCs: ``i_rst_n`` AND the APB-side CDC reset through ``ri_reset_sync``
  on the core clock. Its assertion follows either reset at once; its release comes two
  core cycles after the APB side has left reset, so both toggles of both CDCs are at
  their reset value before either side runs.
* ``core_alive`` = ``core_rst_p_n`` through a further ``ri_sync`` (a clean APB-domain
  level for the state machine).

A transfer that starts while the core is in reset waits one cycle in WAIT, sees
``core_alive`` low and completes with PSLVERR and PRDATA zero. A transfer whose core side
goes into reset after it was offered loses its access (both CDCs are reset, so no stale
request or response can appear later) and completes with PSLVERR as soon as
``core_alive`` falls, at most about three APB cycles after the reset. Hence no access
hangs on a core reset. Whether a write that raced a core reset took effect is not
defined: the reset clears the register file anyway.

Register file
-------------

* Registers reset (core reset): CTRL 0, RING_SIZE 4, WDOG_RD/WR 4096, DRAIN_LIMIT 65536,
  STARVE_LIMIT 16, SCRUB_INTV 1024, CE_THRESH 1, IRQ_ENABLE 0, everything else 0.
* Errors: unmapped offset, a write to a read-only register, or a refused injection
  write: PSLVERR, no change. Refused are a write to INJ_CTRL whose merged value (old
  value, write data and byte strobes) has ARM set with TARGET INJ_FIFO while
  ``inj_fifo_id(inj_mask)`` is ``FIFO_IDS`` or more, and any write to INJ_MASK_LO, _HI or
  _X while ``inj_arm`` is set. Both conditions are made from the register file's own
  registers in the execute cycle and enter the response's error bit with the other
  errors; the response CDC carries it to PSLVERR unchanged, so PSLVERR is exact. As a
  consequence an armed INJ_FIFO injection always names a storage (assertion
  ``a_inj_fifo_id``) and an armed mask never changes (``a_inj_mask_held``).
* Byte strobes: each register is updated as ``(old & ~mask) | (wdata & mask)`` with the
  byte mask from PSTRB. The ring base alignment bits are constant zero.
* ``o_csr`` is driven straight from the registers (levels); ``o_csr_pulse`` is
  registered: RESUME and SW_ABORT from CTRL bits 2 and 3, DOORBELL on a RING_PROD write,
  ERR_CLEAR on ERR_CLEAR.CAPTURE; each is high for exactly one cycle, the cycle after the
  write executes, together with the updated register values.
* Interrupt status: ``status_nxt = (status & ~w1c) | set``, so an event in the clearing
  cycle is kept. Set sources: DONE from ``i_cp_evt.done``, CMD_ERR from
  ``i_cp_evt.cmd_err``, FATAL from ``i_cp_evt.fatal`` or any error report of class
  DQ_PARITY, CTRL_PAR or HUNG, CE from the error log. Outputs are levels, the AND of two
  registers: ``o_irq_done`` covers DONE and CMD_ERR, ``o_irq_ce`` CE, ``o_irq_fatal``
  FATAL. The command processor's events arrive registered (one cycle after their cause),
  so DONE, CMD_ERR and FATAL are set two cycles after the completion write's B response
  or the fatal detection.
* Injection: INJ_CTRL.ARM clears when any bit of ``i_inj_done`` (one per ``ERRI_*``
  unit: the scratchpad, accumulator, DMA engine and the units with injectable FIFOs) or
  ``i_cp_evt.inj_done`` (descriptor queue and the command processor's FIFOs) pulses
  while INJ_CTRL.EVERY is 0, unless software writes INJ_CTRL in that cycle.
* CFG0/CFG1 are constants computed from the configuration parameter.
* Offsets come from ``ri_reg_pkg``, except the four PERF_BAR_* offsets (0x0D0..0x0DC),
  which ``ri_ras_pkg`` names ``OFS_PERF_BAR_*`` (distinct names, so the two packages
  can both name them without a clash).

Error log
---------

* Selection: among the ``ERR_IN`` reports valid in a cycle, the lowest index wins
  (priority encoder over eight inputs).
* Capture: when no capture is held (or in the clear cycle), the selected report's class,
  source, address and detail and ``i_cp_sts.cur_tag`` are loaded one cycle after the
  report. They hold until ERR_CLEAR.CAPTURE. MULTI is set by a report while a capture is
  held, or by several reports in the capture cycle.
* Lost reports: ``i_err_lost`` (one bit per ``ERRI_*`` index, a pulse when that unit
  dropped a report because its report queue was full; the DMA engine drives its bit,
  the others are tied to zero until their units drive them) sets ERR_FIRST0.LOST one
  cycle later; ERR_CLEAR.CAPTURE clears it, a loss in the clear cycle keeps it set. The
  input has a default of zero, so an instance that does not connect it builds unchanged.
* Corrected-error counters: ``i_ce_spm`` and ``i_ce_acc`` (at most one event per memory
  per cycle) each increment a 32-bit counter that saturates at all ones; ERR_CLEAR.CE
  clears both. The cycle after a count, the registered counters are compared with
  CE_THRESH (increment and compare in separate stages); a count leaving a counter at or
  above a non-zero threshold raises the CE event, which sets IRQ_STATUS.CE one cycle
  later (three cycles after the corrected error).

Performance counters
--------------------

CYC (64 bits, one incrementer) counts cycles with CTRL.ENABLE; BUSY counts cycles with
``i_cp_sts.busy``; CMDS counts advances of ``i_cp_sts.cons_index`` (one completion record
each; the command processor advances it by at most one per cycle, which an assertion
checks). The four barrier-wait counters PERF_BAR_LOAD, PERF_BAR_IN, PERF_BAR_OUT and
PERF_BAR_STORE (32 bits each, one incrementer each) count the cycles with
``i_cp_sts.bar_load``, ``bar_in``, ``bar_out`` and ``bar_store`` high (the compute
dataflow chapter, Band streaming, defines when a stage waits); the levels are sampled
as they arrive, so a count lands in the register one cycle after the waiting cycle.
Resident commands leave them unchanged. All wrap and are cleared by the core reset
only (no register clears them). A read of PERF_CYC_LO latches the upper word for
PERF_CYC_HI; the other counters are read as they stand.

Timing
------

Core domain: the longest paths are the read multiplexer (12-bit decode, about 45 inputs
of 32 bits) from ``req_r`` to the response CDC register, the 64-bit cycle incrementer and
the 32-bit saturating counters; each is one stage. APB domain: a three-state machine.

Assertions
----------

* APB: PREADY only in an access phase; no PREADY in the first cycle of a transfer;
  manager holds the transfer while PREADY is low; one access in flight; request held
  until accepted unless the core went into reset; legal state.
* Top: no transfer waits longer than 128 APB cycles while the core runs; interrupts
  known.
* Register file: one access at a time; response only for a pending access; an access
  executes once; command pulses last one cycle; RING_SIZE writes take effect.
* Error log: the selected report is the lowest valid one; a capture holds until cleared;
  the first error is captured; counters saturate.
* Performance counters: the consumer index advances by at most one per cycle; the
  compute stage never waits for its input and its output buffer in the same cycle
  (``bar_in`` and ``bar_out`` exclusive).
* CDC cells: the ``ri_hs_cdc`` handshake stability properties (common-cell chapter).

Verification
------------

The barrier-wait counters were checked with a private bench (not part of the
repository) around ``ri_ras_top`` at Sensor-hub, core clock 400 MHz, APB 100 MHz: 3,000
and then 500 cycles of random ``bar_*`` levels (``bar_in`` and ``bar_out`` never
together), each followed by APB reads of 0x0D0..0x0DC compared with counts kept in the
bench (all equal, for example 1,532 / 995 / 1,003 / 767 after the first run); a write
to PERF_BAR_IN returns PSLVERR and changes nothing, 0x0E0 stays unmapped, and a core
reset clears all four. Wrapping at 2^32 was not simulated. No top-level test reads the
four registers yet.

Synthesis with the counters (``syn/run_synth.sh ras:1``, Sensor-hub): 6,014 ASAP7 cells,
worst setup slack +1,260.1 ps (from ``i_cp_sts`` into a barrier-wait counter) and
+1,846.1 ps register to register; every input-to-output path allowed. Both
configurations on this release: integration guide, Synthesis.

Known limits
------------

* An APB transfer waits for the core domain without a time limit: if the core clock
  stops while the core is out of reset, the transfer does not complete. (A reset always
  completes it.)
* PPROT is ignored.
