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
(ri_ras_top)   both       link reset of both CDCs: APB-side state machine,
                          core-side follower, ri_reset_cross of the core
                          reset, one ri_sync each way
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
   once to the request CDC while the core is out of reset and the link is up (see
   below); the response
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

The two CDCs are reset together by a link reset that either domain's reset starts. The
rule for each ``ri_hs_cdc``: clearing a set request toggle while the destination runs
makes a spurious word, and a destination reset that clears a set acknowledge makes one
unless the source toggle is cleared before the destination leaves reset. So the
destination side of each CDC is reset first and released only with the source toggle
cleared, and every ordering step waits for a synchronized echo of the other domain.

* Triggers, APB clock: ``apb_rst_s_n`` (the APB reset through a two-flop ``ri_sync``, so
  that the link state's flops change together) and ``core_rst_p_n`` (the core reset
  through ``ri_reset_cross``: caught asynchronously, so a core reset pulse shorter than
  an APB cycle still counts, then two APB flops). ``core_alive`` is ``core_rst_p_n``.
* Handshake: the APB side's state ``lnk_state_r`` is a two-bit code (``lnk_state_e``:
  UP 00, ENTER 01, HOLD 11, LEAVE 10) sent to the core side through a two-flop
  ``ri_sync`` (``lnk_code_c``). The core side is in link reset while bit 0 of what it sees
  is set (``lnk_rst_c``) and echoes what it sees one core edge later (``lnk_echo_c_r``),
  when its flops have taken it; the echo returns through a two-flop ``ri_sync``
  (``lnk_echo_p``). ENTER, HOLD and LEAVE end only on the echo of their own code, and
  each is entered while the echo still shows the code before it, so the echo shows the
  new code only once the core side has seen it: each echo acted on answers the current
  state, also after a reset cut a link reset short. UP goes to ENTER without an echo
  (the echo then shows 10 or 00).
* States: ENTER (request; wait for its echo), HOLD (the request CDC's APB side is
  reset too; wait for its echo and until both triggers are high), LEAVE (release; the request CDC's APB
  side still reset; wait for its echo), UP (everything out of reset; the APB front end
  may issue). The response CDC's APB side is in reset in every state but UP. The code
  changes one bit at a time (UP, ENTER, HOLD, LEAVE, UP), except for one step below.
  While a trigger is low, UP goes to ENTER, HOLD stays, and LEAVE returns to HOLD on its
  echo (``lnk_again_r``: also when the trigger was low only for a while after LEAVE began);
  HOLD goes to LEAVE on its echo once both triggers are high. While both triggers are low the state is ENTER whatever it was (the state flops
  have no reset input; this is their synchronous reset); from LEAVE both bits change, and
  the core side may see 00 or 11 in between, which keep it out of link reset or put it
  in, and whose echoes ENTER does not take. At power-up the state, code and echo flops
  start unknown and are defined once both resets have been low together for one round
  trip of the code (up to five APB and four core cycles; integration guide, Reset).
* Core side: ``lnk_rst_c`` resets the core sides of both CDCs and closes the register
  file's access path (``i_acc_en`` low: nothing is taken or executed and a pending
  access is dropped), for exactly the cycles the response CDC's core side is in reset.
  The path is also closed during the core reset, and after it (``core_hold_r``, set at
  the core reset's first edge) until ``lnk_rst_c`` has been seen high since the core
  reset started, i.e. until the link reset that the core reset starts has reached the
  core side and dropped whatever access was issued before the APB side saw the core
  reset. With a core clock much slower than the APB clock that can happen, and end,
  before the core reset is released.
* Order, request CDC: core side (destination) from the first core edge that sees the
  request code; APB side (source) in HOLD and LEAVE, entered from ENTER only on its echo,
  so its toggle is cleared while the destination is in reset; the release code follows
  HOLD, so the cleared toggle is stable for a round trip before the destination leaves
  reset. The source also leaves reset in the jump to ENTER, with a cleared toggle that
  is given nothing before UP.
* Order, response CDC: APB side (destination) in reset from the first edge of ENTER; core
  side (source) reset and released while the APB side stays in reset, because UP
  follows only the echo of the release code, after ENTER's echo. No access can be issued during the
  link reset, so the response toggle is zero when UP begins (assertion
  ``a_lnk_up_empty``).

A transfer that starts while the core is in reset waits one cycle in WAIT, sees
``core_alive`` low and completes with PSLVERR and PRDATA zero. A transfer whose core side
goes into reset after it was offered loses its access or its response in the link reset
and completes with PSLVERR as soon as ``core_alive`` falls, within about four APB cycles
of the core reset; hence no access hangs on a core reset, and the write of such a transfer
has no effect (either it executed before the core reset, which clears it, or it is
dropped). After an APB reset the front end issues nothing until UP, so the response of
an access cut off by the reset is dropped in the link reset and never answers a later
transfer; the access itself executed before the link reset reached the core side or
not at all. Register values are kept across an APB reset.

The assertions at the end of ``ri_ras_top`` check the handshake discipline
(``a_lnk_echo``: ENTER, HOLD and LEAVE end only on their echo; ``a_lnk_gray``: one code bit
changes at a time but in the jump to ENTER), that both CDCs are empty when the link comes up
(``a_lnk_up_empty``), and that no transfer hangs while both clocks run
(``a_apb_no_hang``, counted in rounds in which each clock has had an edge, 96 at most, so
a stopped core clock never fires it); ``ri_hs_cdc`` checks that a source reset clears a
set request toggle only while its destination is in reset (``a_src_rst_order``),
``ri_ras_apb`` that a response appears only for the access the current transfer issued
(``a_rsp_solicited``), and ``ri_ras_regs`` that a closed access path is not used
(``a_acc_closed``).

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
the 32-bit saturating counters; each is one stage. APB domain: a three-state machine and
the four-state link-reset machine.

Assertions
----------

* APB: PREADY only in an access phase; no PREADY in the first cycle of a transfer;
  manager holds the transfer while PREADY is low; one access in flight; request held
  until accepted unless the core went into reset; a response only for the access of the
  current transfer; legal state.
* Top: no transfer waits more than 96 rounds in which both clocks have had an edge;
  ENTER, HOLD and LEAVE end only on their echo, and the link code changes one bit at a time
  except in the jump to ENTER while both resets are low; both CDCs are empty when the
  link comes up; interrupts known.
* Register file: one access at a time; response only for a pending access; an access
  executes once; a closed access path takes, executes and holds nothing; command pulses
  last one cycle; RING_SIZE writes take effect.
* Error log: the selected report is the lowest valid one; a capture holds until cleared;
  the first error is captured; counters saturate.
* Performance counters: the consumer index advances by at most one per cycle; the
  compute stage never waits for its input and its output buffer in the same cycle
  (``bar_in`` and ``bar_out`` exclusive).
* CDC cells: the ``ri_hs_cdc`` handshake stability and reset-order properties
  (common-cell chapter).

Verification
------------

The barrier-wait counters were checked with a private bench (not part of the
repository) around ``ri_ras_top`` at Sensor-hub, core clock 400 MHz, APB 100 MHz: 3,000
and then 500 cycles of random ``bar_*`` levels (``bar_in`` and ``bar_out`` never
together), each followed by APB reads of 0x0D0..0x0DC compared with counts kept in the
bench (all equal, for example 1,532 / 995 / 1,003 / 767 after the first run); a write
to PERF_BAR_IN returns PSLVERR and changes nothing, 0x0E0 stays unmapped, and a core
reset clears all four. Wrapping at 2^32 was not simulated. The top-level band-streaming
tests (``ext_*``) read the four registers over APB before and after each command.

The link reset runs in ``make test``: ``apb_rst_rd_*`` and ``apb_rst_wr_*`` (an APB reset
cutting one access at every point), ``apb_clk_stop_*``, and ``apb_rst_both_*`` (both
resets at random moments, overlapping by zero to tens of cycles and released in either
order, under register traffic at core clock periods of 2.5 to 50.4 ns against a 10.07 ns
APB clock; it fails unless both resets were first seen low together in each of the four
states, and in LEAVE before its echo, in some round). ``make elab`` runs the block's gate
netlist from X in Icarus (``lint/ras_xreset.tcl``, ``dv/gls/ri_ras_xreset_tb.sv``).

Synthesis (``make synth``) and layout (``make pnr``): (README, synthesis table) and
(README, layout table). The worst path of both configurations runs from ``i_cp_sts`` into
a barrier-wait counter; every input-to-output path is allowed.

Known limits
------------

* An APB transfer waits for the core domain without a time limit: if the core clock
  stops while the core is out of reset, the transfer completes only when the clock runs
  again. (A core reset always completes it.)
* PPROT is ignored.
