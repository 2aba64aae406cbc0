Errors
======

This chapter gathers how the block detects, classifies, reports and recovers from errors.
Register fields are in the register chapter, the completion record and the format checks
in the data formats chapter, and each unit's detectors in its own chapter. Where this
release does not build a specified behaviour, the text says "not implemented in this
release".

Error classes
-------------

``ri_pkg::err_class_e`` (4 bits; ``err_class`` in the record, ``ERR_FIRST0[11:8]``):

==== ============= ======= ============================================== ===============
code class         group   detected by (``err_src_e`` of the report)      default action
==== ============= ======= ============================================== ===============
1    RD_BUS        data    DMA load beat with SLVERR/DECERR (DMA);        poison, continue
                           descriptor fetch beat (CP)
2    RPOISON       data    DMA load beat with RPOISON (DMA); descriptor   poison, continue
                           fetch beat (CP)
3    SPM_UE        data    uncorrectable scratchpad sub-word on a port    poison, continue
                           read (SPM) or a scrubber read (SCRUB)
4    ACC_UE        data    uncorrectable accumulator word (ACC)           poison, continue
5    FIFO_DATA     data    parity on a data field of an internal FIFO     poison, continue
6    DESC          command descriptor field check (CP)                    abort
7    FORMAT        command weight-format check (WSD)                      abort
8    WR_BUS        command store B SLVERR/DECERR (DMA); completion        abort
                           record B SLVERR/DECERR (CP)
9    TIMEOUT       command read or write response watchdog (AXI)          abort
10   FIFO_CTRL     command parity on a control FIFO entry (CP, AWIN,      abort
                           BSCH)
11   SW_ABORT      command ``CTRL.SW_ABORT`` (CP)                         abort
12   DQ_PARITY     fatal   descriptor queue parity (CP)                   stop until reset
13   CTRL_PAR      fatal   parity on other control state                  stop until reset
14   HUNG          fatal   drain or fetch/record wait > ``DRAIN_LIMIT``   stop until reset
==== ============= ======= ============================================== ===============

Sources 7 (MAC), 9 (VPP) and 12 (RAS) are defined but report nothing in this release.
FIFO_DATA and CTRL_PAR are defined and handled by the command processor, but no unit
detects them: not implemented in this release.

Exceptions to the table:

* A descriptor whose fetch returned RD_BUS or RPOISON cannot be executed: the command is
  rejected (status ABORTED, tag 0, ``err_addr`` = descriptor address) whatever
  ``ERR_POLICY`` says.
* A WR_BUS on a completion-record write is logged only; the record's command has
  already completed and the consumer index still advances.

Error reports
-------------

Every unit drives one ``err_evt_t`` (interfaces chapter): ``valid`` high for one cycle
per error, with class, source, address and detail, from a register. The eight reports
(``ERRI_*`` order: DMA, WSD, SPM, ACC, VPP, AWIN, BSCH, CP) go to both the command
processor (which classifies them for the executing command) and the error log (first-
error capture). The command processor's own report (index ``ERRI_CP``) carries the
errors it detects itself: a rejected descriptor, a completion-write error, a software
abort, a job FIFO parity error, DQ_PARITY and HUNG. A unit with more reports than one
per cycle queues them (DMA: one pending slot per kind; SPM: two per bank; accumulator:
one pending report, sent the cycle after; command processor: one pending register per
report type, fatal first); a report that finds its queue full is dropped or, in the
accumulator, merged into the pending one (class and source kept, address and detail of
the merged report lost); the data it concerns is still poisoned.

``addr`` and ``info`` by class:

=============== ==================================== ========================================
class           ``addr``                             ``info``
=============== ==================================== ========================================
RD_BUS, RPOISON external byte address of the beat    ``[7:4]`` AXI ID, ``[1:0]`` RRESP
                (DMA); descriptor address (CP)       (DMA); 0 (CP)
SPM_UE          scratchpad byte address of the word  ``[15:8]`` syndrome, ``[7:0]`` lowest
                                                     uncorrectable sub-word
ACC_UE          ``bank * acc_entries + entry``       ``[15:8]`` syndrome, ``[7:0]`` word
                                                     ``r * NUM_LANES + p``
DESC            descriptor address                   ``[15:8]`` descriptor word, ``[7:0]``
                                                     check code (command processor chapter)
FORMAT          scratchpad byte address of the       block row ``[31:16]``, tile position
                failing pointer, header or column    ``[15:4]``, check ``[3:0]``
                index
WR_BUS          burst address (DMA); record address  ``[7:4]`` AXI ID, ``[1:0]`` BRESP
                (CP)                                 (DMA); 0 (CP)
TIMEOUT         oldest outstanding burst (load and   ``[8]`` write, ``[7:4]`` AXI ID
                store IDs); 0 for the fetch and
                record IDs
FIFO_CTRL       0                                    BSCH: the group's entry; otherwise 0
others          0                                    0
=============== ==================================== ========================================

Data errors
-----------

By default a data error does not stop the command. The data concerned is marked
poisoned (one bit per 64-bit lane) and the poison follows it: stored with the data in
the scratchpad, carried through the window or the weight path, the array, the
accumulator and the post-processor, and out on WPOISON (dataflow chapter, Poison). The
command completes; its record has status 1 (completed with poisoned data) when a data
error was reported during the command or ``poison_count`` is non-zero, and
``err_class`` names the first error. A poisoned word that is read again is not reported
again: poison is data, only its detection is an error.

``ERR_POLICY`` turns a data error into a command error, one bit per class; a set bit
makes that class abort the executing command:

=== ========= =========================================================
bit class     effect when set
=== ========= =========================================================
0   RD_BUS    a load beat with SLVERR/DECERR aborts the command
1   RPOISON   a load beat with RPOISON aborts the command
2   SPM_UE    an uncorrectable scratchpad word read by a port aborts
3   ACC_UE    an uncorrectable accumulator word aborts
4   FIFO_DATA a data-field FIFO parity error aborts (no detector yet)
=== ========= =========================================================

The policy is sampled when the report reaches the command processor. Reports are
attributed to the command executing at that moment (from dispatch until its record is
handed to the writer); a report outside a command is only logged. Reports of the
scrubber belong to no command: they reach the error log and counters only, and never
change the executing command's status.

Command errors and the abort sequence
-------------------------------------

A command error, or a data error whose policy bit is set, aborts the executing command:

1. Stop new work: the loop nest pushes no further window fill or job; a DMA task not
   yet accepted is withdrawn.
2. Flush: ``o_flush`` pulses for one cycle; the nest's job FIFOs, the weight stream
   decoder, the bitmap scheduler, the activation window, the accumulator (both banks
   return to the allocated state) and the post-processor drop their work. Scratchpad
   responses to reads issued before the flush are counted and discarded.
3. Stop new bursts: ``o_dma_abort`` is held high; the DMA engine starts no burst, no
   scratchpad read and no store AW; an AR or AW already in the output register stays
   until accepted, as AXI requires, and the W beats of granted store bursts are sent.
4. Wait for every outstanding response: the command processor waits until the DMA
   engine has no load or store burst outstanding (late read data is accepted and
   dropped) and every compute unit is idle.
5. Write the completion record: status 2 (aborted), ``err_class``, ``err_info`` and
   ``err_addr`` of the command's first error (which may be an earlier data error, not
   the error that caused the abort), the poison count and the statistics so far.
6. Continue or stop: with ``CTRL.STOP_ON_ERR`` clear the next command is dispatched;
   with it set the queue stops (``STATUS.STOPPED``) after any ABORTED record, a
   rejected descriptor's included, until ``CTRL.RESUME``. Prefetching and descriptor
   checks continue while stopped.

Nothing written before the abort is undone: scratchpad bytes of a load, outputs of
pixel groups already drained and external bytes of store bursts already issued keep
their values. ``IRQ_STATUS.CMD_ERR`` is set when the aborted record's write completes.
A rejected descriptor (DESC, or an unreadable one) takes only steps 5 and 6.

Timing (command processor chapter): a report on a unit's ``o_err`` in cycle ``t`` sets
the abort request at ``t+2`` (the nest stops), and ``o_flush`` and ``o_dma_abort`` at
``t+3``; the drain is watched from ``t+5``. When the last idle rises in cycle ``d``
the record is handed over at ``d+1`` (when the record writer is free), the next
(already checked) command is dispatched
at ``d+2`` and its DMA task offered at ``d+3``.

Specified: after a failed command the next command issues its first read within 64
cycles of the last outstanding response. The path above is 3 cycles plus the DMA
engine's AR issue latency; no shipped test measures it yet (test plan: planned).

A software abort (``CTRL.SW_ABORT``) during a command aborts it with class SW_ABORT;
outside a command it is ignored. When several errors reach the command processor in one
cycle, the record takes, in order of precedence: a unit report (lowest ``ERRI_*``
index), the DMA task result, a job FIFO parity error, a software abort.

Fatal errors
------------

DQ_PARITY (a descriptor queue head fails its parity check), CTRL_PAR (parity on other
control state; no detector in this release) and HUNG (an abort drain longer than
``DRAIN_LIMIT``, measured by the DMA engine while it drains and by the command processor
while it waits in step 4, or a wait longer than ``DRAIN_LIMIT`` for a descriptor-fetch or
record-write response after its TIMEOUT) need a reset. The command processor then:

* stops issuing: no fetch, no descriptor check, no dispatch, no job, no DMA burst and no
  new completion record; the executing command gets no record and ``RING_CONS`` stops;
* keeps accepting responses: RREADY stays high, read data of aborted loads is dropped,
  store B responses are taken, and a record write already in progress completes;
* sets ``STATUS.FATAL`` and ``IRQ_STATUS.FATAL`` (``o_irq_fatal`` when enabled).

There is no flush: compute work already generated (jobs in the loop nest's FIFOs and
in the units) may still run; the nest generates nothing new. The error log, the
counters and the scrubber keep working.

Watchdogs
---------

* Read and write response (``WDOG_RD``, ``WDOG_WR``; 0 = off). One timer per AXI ID
  (fetch, load 0, load 1 use the read limit; completion and store the write limit)
  runs while the ID has bursts outstanding and restarts when one of them completes (last
  R beat or B). At the limit the ID reports one TIMEOUT and stays quiet until its next
  completion. The timer therefore bounds the time an ID goes without completing a
  burst, not the age of each burst as the register chapter's wording ("a read burst may
  stay outstanding") suggests.
* A TIMEOUT is a command error. On a load or store ID it belongs to the executing DMA
  command. On the fetch or record ID it is logged but aborts no command; the command
  processor then waits for that ID's next response.
* Abort drain (``DRAIN_LIMIT``, 0 = off): past the limit the bus is declared hung
  (HUNG, fatal).
* Fetch and record responses: after a TIMEOUT on the fetch or record ID, a wait for that
  ID's next response longer than ``DRAIN_LIMIT`` (0 = off) declares the bus hung (HUNG,
  fatal).

First-error capture
-------------------

``ri_ras_errlog`` watches the same eight reports. When no capture is held, the report
of the lowest index valid in a cycle is captured one cycle later: ``ERR_FIRST0`` VALID,
class and source; ``ERR_FIRST1`` and ``ERR_FIRST2[7:0]`` the address;
``ERR_FIRST2[31:16]`` the tag of the last dispatched command (``STATUS[31:16]``) at
capture time; ``ERR_FIRST3`` the detail. MULTI is set by any further report while the
capture is held, or by several reports in the capture cycle. The capture holds until
``ERR_CLEAR.CAPTURE``; a report in the clearing cycle is captured anew. The capture is
independent of the completion records: it spans commands and also takes reports made
outside a command.

Corrected errors
----------------

``CE_SPM`` counts scratchpad reads that corrected at least one sub-word (port reads,
scrubber reads and the read half of a read-modify-write), ``CE_ACC`` corrected
accumulator words read (update and drain). Both are 32-bit, saturate at all ones and
clear with ``ERR_CLEAR.CE``. Each counted correction that leaves either counter at or
above a non-zero ``CE_THRESH`` sets ``IRQ_STATUS.CE`` three cycles after the unit's
correction pulse (``o_irq_ce`` when enabled). A corrected word is used as corrected and
written back (scratchpad correct-on-read; accumulator write-back of the updated entry).
Uncorrectable errors are not counted; each is a report.

Error injection
---------------

``INJ_CTRL.TARGET`` selects one detector, ``INJ_MASK_*`` (73 bits) the bits to flip,
``EVERY`` once or on every access, ``ARM`` enables; a single shot clears ``ARM`` when
applied and is not repeated until ``ARM`` has been cleared and set again.

====== =============== ============================================================
target what is flipped (mask bit ``i`` flips bit ``i`` unless stated)
====== =============== ============================================================
1      scratchpad      first written sub-word of the next requester write: data 0..63,
                       poison 64, check bits 65..72 of the stored codeword
2      accumulator     word 0 (row 0, lane 0) of the next entry write: data 0..31,
                       poison 32, check bits 33..39
3      descriptor      next queue write: mask 0..63 flip descriptor bits 0..63 (words
       queue           0, 1), mask 64..72 the parity bits of words 0..8; an odd count
                       per 32-bit group is detected (DQ_PARITY, fatal)
4      internal data   not implemented in this release: no FIFO takes this target, and
       FIFO            an armed single shot stays armed
5      AXI read data   next R beat of any ID at the capture register: data bits 0..63
====== =============== ============================================================

On Vision-inference (256-bit beats) the read-data injection applies the whole 73-bit mask
to beat bits 0..72, so mask bits 64..72 also flip data bits 64..72; on Sensor-hub only
bits 0..63 exist. A flipped read beat is not an error by itself: it lands as data
(descriptor fields, scratchpad contents) and is caught, if at all, by a later check.

Outcomes of the required races
------------------------------

* An uncorrectable word reported in the cycle a command aborts for another reason: the
  command is aborted once; the record names whichever error comes first by the
  precedence above; later reads of the word return it poisoned.
* A bus error on the last beat of a load burst whose earlier beats already reached the
  scratchpad: the earlier beats stay written and unpoisoned, except destination lanes
  that also take bytes of the failed beat (realignment). Policy clear: the failed
  beat's lanes are written poisoned and the task continues. Policy set: the command
  aborts; words of that beat not yet written when ``o_dma_abort`` rises are dropped.
* A count mismatch found after part of its block row was scheduled: the tiles before it
  were delivered and may have issued; the abort flushes their partial sums with the
  banks, and outputs of pixel groups drained earlier stay written.

Not implemented in this release
-------------------------------

* Detection of FIFO_DATA and CTRL_PAR; the INJ_FIFO target. Parity exists on the
  descriptor queue, the loop-nest job FIFOs, the window's fill and request queues and
  the scheduler's group queue; the other internal FIFOs carry none.
