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
                           (WSD, AWIN, BSCH, VPP, DMA)
6    DESC          command descriptor field check (CP)                    abort
7    FORMAT        command weight-format check (WSD)                      abort
8    WR_BUS        command store B SLVERR/DECERR (DMA); completion        abort
                           record B SLVERR/DECERR (CP)
9    TIMEOUT       command read or write response watchdog (AXI)          abort
10   FIFO_CTRL     command parity on a control field of an internal FIFO  abort
                           (CP, WSD, AWIN, BSCH, ACC, VPP, DMA)
11   SW_ABORT      command ``CTRL.SW_ABORT`` (CP)                         abort
12   DQ_PARITY     fatal   descriptor queue parity (CP)                   stop until reset
13   CTRL_PAR      fatal   parity on other control state (DMA: the        stop until reset
                           control fields of IDs 23, 27 and 28, IDs 31
                           to 33; WSD: IDs 34, 35)
14   HUNG          fatal   drain or fetch/record wait > ``DRAIN_LIMIT``   stop until reset
==== ============= ======= ============================================== ===============

Sources 7 (MAC) and 12 (RAS) are defined but report nothing in this release; the
post-processor (source 9) reports only its FIFO parity errors. FIFO_DATA and FIFO_CTRL
are detected by the internal FIFO parity (below); CTRL_PAR by the control fields of the
DMA engine's descriptor-fetch buffer, store B tracker and W-order FIFO, by its client
request FIFOs, completion B buffer and watchdog issue-time FIFOs (IDs 31 to 33), and by
the weight stream decoder's cursor valid bits and epoch (IDs 34, 35).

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
per cycle queues or selects them; the data a dropped report concerns is still poisoned:

* DMA engine: one pending slot per source (load data errors, store write errors,
  timeouts, and one per FIFO 21..28 and 31..33), served in the order timeouts, FIFO parity,
  store write errors, load data errors, so only a stream of reports of one kind can drop
  reports of that kind or a lower one. A report that finds its slot full is dropped and
  ``o_err_lost`` pulses, which sets ``ERR_FIRST0[2]`` LOST until ``ERR_CLEAR.CAPTURE``.
* Scratchpad: a report queue of ``SPM_RD_LAT + 1`` (4) entries per bank; a bank holds its
  reads while the queue lacks room for their reports, so no report is dropped (scratchpad
  chapter, Error reports).
* Accumulator: a report queue of 32 entries (internal FIFO 15). The oldest queued report
  leaves first, then the update path's, then the INT4 fold's, then the drain path's; the
  others are queued. While more than five reports wait the queue holds the issue of
  groups (accumulator chapter, Error report queue), so no report is dropped and
  ``info[16]`` (the lost flag) is 0. LOST is not set.
* Weight stream decoder: one report per cycle in the order FIFO_CTRL, FORMAT,
  FIFO_DATA; a lower report of the same cycle is dropped (LOST is not set). The
  activation window, the bitmap scheduler and the post-processor give one report
  (FIFO_CTRL) when both fields of an entry fail in one cycle.
* Command processor: one pending register per report kind, fatal first; reports are
  not lost in it (merges are of identical reports, see its chapter).

The error log loses no report that reaches it: it captures the first and MULTI records
every further one. Of the error log's ``i_err_lost`` inputs only the DMA engine's is
connected in this release.

``addr`` and ``info`` by class:

=============== ==================================== ========================================
class           ``addr``                             ``info``
=============== ==================================== ========================================
RD_BUS, RPOISON external byte address of the beat    ``[7:4]`` AXI ID, ``[1:0]`` RRESP
                (DMA); descriptor address (CP)       (DMA); 0 (CP)
SPM_UE          scratchpad byte address of the word  ``[19:16]`` requester (``SPM_P_*`` port
                                                     of the read or read-modify-write, 8
                                                     for the scrubber), ``[15:8]``
                                                     syndrome, ``[7:0]`` lowest
                                                     uncorrectable sub-word
ACC_UE          ``bank * acc_entries + entry``       ``[16]`` lost flag, ``[15:8]``
                                                     syndrome, ``[7:0]`` word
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
FIFO_DATA,      0                                    DMA: ``[5:0]`` FIFO ID, ``[8]`` 1 for
FIFO_CTRL,                                           the control field; BSCH (both
CTRL_PAR                                             classes): the group's entry;
                                                     otherwise 0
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
4   FIFO_DATA a data-field FIFO parity error aborts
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
the record is handed to the completion writer's queue at ``d+1``, the next (already
checked) command is dispatched at ``d+2`` and its DMA task accepted at ``d+3``.

Specified: after a failed command the next command issues its first read within 64
cycles of the last outstanding response. From that response the DMA engine is idle 3
cycles later and the next command's first AR is offered 12 cycles later; the command
processor chapter gives the cycle budget and its conditions. ``err_latency_v`` and
``err_latency_s`` measure it from the bus monitor and fail above 64 cycles (test plan;
results in the README).

A software abort (``CTRL.SW_ABORT``) during a command aborts it with class SW_ABORT;
outside a command it is ignored. When several errors reach the command processor in one
cycle, the record takes, in order of precedence: a unit report (lowest ``ERRI_*``
index), the DMA task result, a job FIFO parity error, a software abort.

Two commands in flight
----------------------

With command overlap (compute dataflow chapter, Command overlap) a resident compute
command B may run while the previous resident compute command A drains its last banks
through the post-processor. While A is in flight, a report belongs to A when it comes
from the post-processor, from the accumulator's drain path, or from the scratchpad with a
post-processor port in its port field, and when a post-processor job of A fails its job
FIFO parity check; every other report belongs to B. Each record carries its own first
error, poison count and statistics.

* A aborts: both commands are flushed and drained as for any abort; A's record is ABORTED
  with its first error. B has written nothing (the post-processor serves jobs in order
  and holds B's jobs until A's record): it runs again from its descriptor, keeping the
  first error and data-error flag it captured, with its counts restarted; if B has an
  abort of its own by then, its record (ABORTED, its first error) follows A's instead.
* B aborts while A drains: the abort waits until A's record has been handed over (A
  completes exactly: it needs only the post-processor and the accumulator drain path),
  then B's flush, drain and ABORTED record follow.
* Software abort: both commands in flight are aborted (two ABORTED records, class
  SW_ABORT, in ring order).
* Stop on error: the queue stops after an ABORTED record; a B that is to run again waits
  until resume; a B aborted on its own gets its record first.
* Fatal errors and reset end both commands without records, as for one command.

Fatal errors
------------

DQ_PARITY (a descriptor queue head fails its parity check), CTRL_PAR (the control fields
of the DMA engine's descriptor-fetch buffer, store B tracker and W-order FIFO, IDs 23, 27
and 28; its client request FIFOs, completion B buffer and watchdog issue-time FIFOs, IDs
31 to 33; the decoder's cursor valid bits and epoch, IDs 34 and 35) and HUNG (an abort drain longer than
``DRAIN_LIMIT``, measured by the DMA engine while it drains and by the command processor
while it waits in step 4, or a wait longer than ``DRAIN_LIMIT`` for a descriptor-fetch or
record-write response after its TIMEOUT) need a reset. The command processor then:

* stops issuing: no fetch, no descriptor check, no dispatch, no job, no DMA burst and no
  new completion record; the executing command gets no record and ``RING_CONS`` stops;
* keeps accepting responses: RREADY stays high, read data of aborted loads is dropped,
  store B responses are taken, and the records already handed to the completion
  writer (the one being written and up to two queued) are written, except after a
  W-order parity error (ID 28), which stops W beats of both sources, so a record whose
  W has not left is not written, and after a parity error of the record AW or W request
  FIFO (ID 31), whose failing entry never leaves, so neither does any record behind it;
* sets ``STATUS.FATAL`` and ``IRQ_STATUS.FATAL`` (``o_irq_fatal`` when enabled).

There is no flush: compute work already generated (jobs in the loop nest's FIFOs and
in the units) may still run; the nest generates nothing new. The error log, the
counters and the scrubber keep working.

Watchdogs
---------

* Read and write response (``WDOG_RD``, ``WDOG_WR``; 0 = off). The watchdog bounds the
  age of every outstanding burst, counted from its AR or AW grant to its last R beat or
  its B. Per AXI ID (fetch, load 0, load 1 use the read limit; completion and store the
  write limit) it keeps the issue time of each outstanding burst; AXI returns the bursts
  of one ID in order, so the oldest one is checked. When the oldest burst's age reaches
  the limit the ID reports one TIMEOUT; when that burst completes, the next one becomes
  the oldest and reports in turn if it is over the limit. Every burst outstanding for
  longer than the limit is therefore reported, within 3 cycles of reaching the limit
  when it is the oldest of its ID, else as soon as the bursts before it completed.
* A TIMEOUT is a command error. On a load or store ID it belongs to the executing DMA
  command: class TIMEOUT in its record (the address of the oldest burst in
  ``err_addr``), abort. On the fetch or record ID it is logged with class TIMEOUT
  (source AXI, address 0, ``info[7:4]`` the ID) and aborts no command: the descriptor or
  record it concerns is still awaited. The command processor then waits for that ID's
  next response; a wait longer than ``DRAIN_LIMIT`` is class HUNG (fatal, below). A
  fetch or record response that does come after its TIMEOUT is used normally: the
  descriptor is executed, the record counts, and the TIMEOUT stays in the error log
  only.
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
4      internal FIFO   next write into the internal FIFO whose ID is ``inj_mask[5:0]``
                       (every write with EVERY): its stored parity is flipped, on the
                       data field when ``inj_mask[6]`` = 0, on the control field when
                       ``inj_mask[6]`` = 1 (see Internal FIFO parity)
5      AXI read data   next R beat of any ID at the capture register: data bits 0..63
====== =============== ============================================================

On Vision-inference (256-bit beats) the read-data injection applies the whole 73-bit mask
to beat bits 0..72, so mask bits 64..72 also flip data bits 64..72; on Sensor-hub only
bits 0..63 exist. A flipped read beat is not an error by itself: it lands as data
(descriptor fields, scratchpad contents) and is caught, if at all, by a later check.

Internal FIFO parity
--------------------

Every internal FIFO, queue and table of the table below carries even parity; none is
left unprotected. Each protected storage has an ID, numbered without gaps by unit
(``ri_pkg::FID_*``, ``FIFO_IDS`` = 36 IDs, 0..35, six-bit IDs), and its entries have a data field, a
control field or both, each with its own parity:

* A data-field parity error reports ``ERR_FIFO_DATA``: what the entry carries leaves
  poisoned (the row says how much) and the command continues, unless
  ``ERR_POLICY.FIFO_DATA`` aborts it.
* A control-field parity error of storage that the command's abort empties or reloads
  (job queues, tag queues, cursors, trackers of one command's bursts) reports
  ``ERR_FIFO_CTRL``, a command error: the command aborts, and the entry is not used as
  it stands (the row says what is done).
* A control-field parity error of control state that outlives the command, where a
  wrong entry pairs the bus's data or responses with the wrong transaction (IDs 23, 27
  and 28), carries a request or response of the command processor's own clients or the
  issue time of any burst (IDs 31 to 33), or holds the decoder's cursor validity and
  epoch (IDs 34, 35), reports ``ERR_CTRL_PAR``: fatal, the block needs a reset (errors classes
  above).

Injection (``INJ_CTRL.TARGET`` = 4, INJ_FIFO): the next write (every write with EVERY)
into the storage whose ID is ``inj_mask[5:0]`` is stored with its parity flipped, on the
data field when ``inj_mask[6]`` = 0 or the control field when ``inj_mask[6]`` = 1; a
storage with one field takes either value of ``inj_mask[6]`` on that field. The unit
pulses its ``o_inj_done`` when a single shot is applied, which clears
``INJ_CTRL.ARM``. After a single shot no further write is flipped until ARM has been
seen low. Software cannot arm an injection that names no storage: the register file
refuses (PSLVERR, nothing changes) a write to ``INJ_CTRL`` that sets ARM with TARGET 4
while ``inj_mask[5:0]`` is 36 or more, and any write to ``INJ_MASK_*`` while ARM is set
(register chapter). A storage that is not written (for example ID 15 while no
uncorrectable accumulator word is found) does not apply the shot until it is written.

Reports: ``addr`` 0; ``info`` 0, except the DMA engine (``info[5:0]`` the FIFO ID,
``info[8]`` 1 for the control field) and the bitmap scheduler (``info`` the entry
field of the group, tile or scale record). Sources: CP, WSD, AWIN, BSCH, ACC, VPP and DMA for their own storage.

===== ====== ======================== ================================ ==================================
ID    unit   storage                  fields (class of a parity        on a parity error
                                      error)
===== ====== ======================== ================================ ==================================
0     cp     loop-nest window-fill    control: the whole entry, one    head held back (never handed
             queue                    bit (FIFO_CTRL)                  out), reported once, removed by
                                                                       the abort's flush
1     cp     loop-nest weight-job     as ID 0                          as ID 0
             queue
2     cp     loop-nest                as ID 0                          as ID 0
             post-processor job queue
3     wsd    tile queue               data: ``vals`` and ``poison``    data: the tile is delivered
             (``ri_wsd_tq``)          of each tile (FIFO_DATA);        poisoned, the stream continues.
                                      control: ``pattern``, ``count``, Control: the tile is not
                                      ``tcol``, ``entry``, the last    delivered, nor any after it; the
                                      flags, ``buf_id``, ``bank``      decoder halts as after a format
                                      (FIFO_CTRL)                      error until the flush
4     wsd    value slots              data: each value word with its   data: every tile of the bundle is
             (``ri_wsd_val``)         sub-word poison (FIFO_DATA);     delivered poisoned. Control: as
                                      control: the bundle descriptor   ID 3
                                      (FIFO_CTRL)
5     wsd    segment queue            control only (FIFO_CTRL)         as ID 3 control
6     wsd    metadata buffers         control only: headers and        as ID 3 control
             (headers, column         column indices (FIFO_CTRL)
             indices)
7     wsd    metadata read-tag queue  control only (FIFO_CTRL)         as ID 3 control
8     wsd    value read-tag queue     control only (FIFO_CTRL)         as ID 3 control
9     wsd    port owner queues        control only (FIFO_CTRL)         as ID 3 control
10    wsd    cursor tables            control only (FIFO_CTRL)         as ID 3 control; the flush
                                                                       reloads the cursors
11    awin   fill command queue       data: ``in_base``, ``oy0``,      data: every byte of the fill is
                                      ``ox0``, ``ky0``, ``kx0``,       poisoned. Control: the command
                                      ``ci0`` (FIFO_DATA); control:    aborts; the walk stays bounded
                                      ``buf_id``, ``npix`` (FIFO_CTRL)
12    awin   read request queue       data: word address, range end,   data: every position of the
                                      rotation, pad-or-zero, fill      operation is poisoned. Control:
                                      poison (FIFO_DATA); control:     as ID 11
                                      read issued, buffer, pixel,
                                      write range, last of fill
                                      (FIFO_CTRL)
13    bsch   group queue              data: weight values and weight   data: every weight of the group
                                      poison of every slot             issues poisoned. Control: the
                                      (FIFO_DATA); control: group      group still issues and the
                                      information, dependency, slot    command aborts. Both in one
                                      valid bits, row tags, tile       entry: one report, FIFO_CTRL
                                      columns, column positions
                                      (FIFO_CTRL)
14    bsch   tile queue               data: values and poison          data: the tile's weights issue
                                      (FIFO_DATA); control: pattern,   poisoned. Control: the command
                                      count, column and group fields   aborts (bitmap scheduler chapter)
                                      (FIFO_CTRL)
15    acc    error-report queue, 32   control only: bank, entry,       the entry leaves in its place as
             entries                  syndrome, word index, lost flag  FIFO_CTRL (address and detail 0);
             (``ri_acc_errq``)        (FIFO_CTRL)                      the uncorrectable report it held
                                                                       is lost, its data is still
                                                                       poisoned
16    vpp    parameter response FIFO  data only: one bit per 64-bit    the parameter record is poisoned
             (4 words) and, at        sub-word over data and poison    (every output of the record's
             Vision-inference, the    (FIFO_DATA); cached words keep   channel in the job)
             record cache             their arrival parity, checked
                                      at use
17    vpp    residual word buffers    data only: one bit per 64-bit    the residual element is poisoned
                                      sub-word over data and poison    (that output element)
                                      (FIFO_DATA)
18    vpp    pending output words     data: one bit per sub-word over  data: the failing sub-words are
                                      data and poison (FIFO_DATA);     written poisoned. Control: the
                                      control: one bit over word       write is dropped
                                      address and strobes (FIFO_CTRL)
19    vpp    PWL table                data only: one bit per entry     the outputs computed with the
                                      (FIFO_DATA)                      table while a failing entry is in
                                                                       it are poisoned (post-processor
                                                                       chapter); reported once per table
                                                                       load
20    vpp    drain buffer (two        data: accumulator values and     data: the failing values are
             entries)                 poison (FIFO_DATA); control:     poisoned. Control: every output
                                      the entry's number and bank      of the entry is poisoned and the
                                      (FIFO_CTRL)                      command aborts
21    dma    load path: reorder-      data: one bit per 64-bit lane    data: the lane leaves poisoned
             buffer beats (RAM and    over {poison, data}              into the realigner. Control: the
             output FIFO); read       (FIFO_DATA); control: one bit    beat is not written into the
             trackers (address, LEN,  per tracker entry (FIFO_CTRL)    reorder buffer; one report per
             first slot)                                               burst; the abort drains it
22    dma    store W buffer           data: one bit per 64-bit lane    data: the lane leaves on WPOISON.
                                      over {poison, data}              Control: the beat leaves with no
                                      (FIFO_DATA); control: one bit    strobe set (writes nothing)
                                      over the strobes (FIFO_CTRL)
23    dma    descriptor-fetch return  data: one bit per 64-bit lane    data: the lane reaches the
             buffer                   over {poison, data}              command processor poisoned, so
                                      (FIFO_DATA); control: one bit    the descriptor is rejected
                                      over {RLAST, RRESP} (CTRL_PAR,   (RPOISON). Control: the beat
                                      fatal)                           leaves as SLVERR and the error is
                                                                       fatal
24    dma    store read-row FIFO      control only (FIFO_CTRL)         the job is not executed; the task
                                                                       aborts (DMA engine chapter)
25    dma    realigner job FIFOs      control only (FIFO_CTRL)         as ID 24
             (load and store)
26    dma    store scratchpad         data only: one bit per 64-bit    the lane leaves on WPOISON
             response FIFO            lane over {poison, data}
                                      (FIFO_DATA)
27    dma    store B tracker          control only (CTRL_PAR, fatal)   fatal: the block stops issuing
28    dma    W-order FIFO of the AXI  control only (CTRL_PAR, fatal)   fatal: no further W beat leaves
             manager
29    wsd    scale-record queue       data: the four scales and their  data: the record leaves poisoned
             (INT4)                   poison (FIFO_DATA); control: the (its sums are poisoned). Control:
                                      entry (FIFO_CTRL)                as ID 3 control
30    bsch   scale-record buffer      data only: one bit over the      the record leaves poisoned (its
             (INT4, 2 entries)        whole record, the four scales,   sums are poisoned); reported when
                                      their poison and the entry       the record is taken, ``info`` its
                                      (FIFO_DATA)                      entry field as stored
31    dma    client request FIFOs     control only: one bit per entry  fatal: the failing entry is held at
             (descriptor-fetch AR,    (CTRL_PAR, fatal)                its FIFO's head and never leaves:
             record AW, record W; 2                                    no AR, AW or W of it; a held W
             entries each)                                             beat stops W of both sources
32    dma    completion B buffer      control only: one bit over       fatal: the response reaches the
                                      BRESP (CTRL_PAR, fatal)          command processor as SLVERR,
                                                                       reported at its handshake; the
                                                                       record's WR_BUS report reaches
                                                                       the error log first: ERR_FIRST0
                                                                       holds WR_BUS from CP with MULTI
                                                                       set; STATUS.FATAL shows the stop
33    dma    watchdog issue-time      control only: one bit per entry  fatal: the failing burst is never
             FIFOs (all five IDs)     (CTRL_PAR, fatal)                timed (no TIMEOUT for it); its
                                                                       response is taken as usual
34    wsd    cursor valid bits        control only (CTRL_PAR, fatal)   fatal: the block stops issuing
                                                                       (weight stream decoder chapter)
35    wsd    command epoch            control only (CTRL_PAR, fatal)   as ID 34
===== ====== ======================== ================================ ==================================

ID 29 was added with INT4 weights after the IDs grouped by unit; later storages follow it
(30 to 35). IDs 34 and 35 are the weight stream decoder's; their detection is that
chapter's.

Injection applies to one write of the entry: the weight stream decoder's first tile of
the next push (ID 3) or next value word or bundle (ID 4) or the next write of IDs 5-10;
the post-processor inverts the parity of every sub-word of the entry (IDs 16, 17, 18
data), of the next table entry written (19) or of the next drain-buffer entry (20), or
its control parity; the DMA engine flips the lane 0 parity of the next reorder-buffer
landing, W buffer push, fetch buffer push or response FIFO push (data) or the parity of
the next tracker, W, fetch buffer or job push (control), of the next push into a client
request FIFO (31: the fetch AR FIFO's when several push in one cycle, then the record
AW's), of the next completion B buffer write (32) or of the next issue-time push (33: any
AR or AW grant, the lowest watchdog index when several are granted in one cycle). Each unit chapter gives the
details.

Reports of ID 23 concern a descriptor, not the executing command: the command
processor does not classify them for it (they reach the error log; the control-field
error is fatal from any source). Its control field reports CTRL_PAR instead of
FIFO_CTRL because a wrong RLAST misaligns every later descriptor of the fetch stream,
which no command abort repairs; IDs 27 and 28 report CTRL_PAR for the same reason (a
wrong B tracker entry or W-order entry pairs responses or W beats with the wrong burst).
IDs 31 to 33 are control state shared with the command processor's own clients (a fetch
or record request, a record's response) or with every burst (the issue times): no
command owns them and no command abort reloads them, so they report CTRL_PAR and enter
no DMA task result.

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
* The scrubber correcting a word that DMA writes in the same cycle: the DMA write marks
  the scrubber's read or queued write-back of that word stale, so the DMA data stays
  (scratchpad chapter, drop rule); the correction is still counted in ``CE_SPM`` and
  no error is reported.
* Back-to-back FP32 updates to one accumulator across a run of absent tiles is not an
  error path: the scheduler spaces two quad sums of one (bank, entry, row) by at least
  two cycles and forwarding covers the rest (compute dataflow chapter, FP32 spacing).

Not implemented in this release
-------------------------------

What follows was checked against the RTL headers and the unit chapters (command
processor, DMA engine, weight stream decoder, activation window, bitmap scheduler,
accumulator, post-processor, RAS) and the top level ``ri_npu_top``; nothing else of this
chapter is missing.

* CTRL_PAR on control state other than the DMA engine's descriptor-fetch buffer, store
  B tracker, W-order FIFO, client request FIFOs, completion B buffer and watchdog
  issue-time FIFOs and the decoder's cursor valid bits and epoch: no state machine or
  configuration register carries parity
  (the descriptor queue has its own class, DQ_PARITY; the requirements ask parity of the
  descriptor queue and the internal FIFOs).
* Error reports of the MAC array (source 7) and of the RAS block (source 12): neither
  has a detector; the array's operands and products carry poison only.
* ``ERR_FIRST0.LOST`` from units other than the DMA engine: only the DMA engine's
  ``o_err_lost`` is connected to the error log. A report dropped by the weight stream
  decoder (a lower report of the same cycle) leaves no trace in LOST (the scratchpad
  drops none); the accumulator records its drops in ``info[16]`` of
  a kept report instead.
* Band streaming (``ext_io``) on a pool command: rejected with DESC (check code 0x03);
  pool operands are resident in the scratchpad.
