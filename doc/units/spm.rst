Scratchpad (ri_spm)
===================

The scratchpad is the on-chip operand store: 1 MiB in 16 banks of 256-bit words
(Vision-inference) or 32 KiB in 4 banks of 64-bit words (Sensor-hub). Every 64-bit
sub-word is stored with its poison bit under an 8-bit Hsiao SECDED code, reads are
corrected and written back, and a scrubber walks the whole array in the background.
``rtl/spm/spm.f`` lists the unit's files:

=============== ==============================================================
module          function
=============== ==============================================================
ri_spm_top      port interface, per-port write encoders, bank routing, response
                return, scrubber, starvation counters, injection control,
                corrected-read count, error-report merge
ri_spm_bank     one bank: arbiter, crossbar, sub-word RAMs, read pipeline with
                SECDED decode, read-modify-write, write-back and error queues
ri_spm_arb      bank arbiter: fixed priority plus round-robin among promoted
                requesters
ri_spm_starve   one starvation counter per requester
ri_spm_wbq      per-bank write-back queue with stale marking
ri_spm_scrub    scrubber request generator (interval counter, address counter)
=============== ==============================================================

It uses the common cells ``ri_ram_1p``, ``ri_secded_enc``, ``ri_secded_dec``, ``ri_fifo``,
``ri_rr_arb`` and ``ri_popcount``.

Ports and handshakes
--------------------

There are ``SPM_PORTS`` (8) requester ports, indexed by ``ri_pkg::SPM_P_*``. A port
presents ``i_req_valid`` with a word address, write enable, write data, byte strobes and
one poison bit per sub-word. ``o_req_ready`` is combinational from ``i_req_valid`` and
``i_req_addr`` of the same cycle (the bank arbitration happens in the request cycle); the
write flag, the strobes and ``i_csr`` reach it only through registers. ``i_req_valid``
must not depend on ``o_req_ready``, and a request must stay unchanged until it is
accepted (the starvation bound and the error-queue room rule below assume it;
``a_nord_hold`` checks the part the room rule needs). A read accepted in cycle ``t`` returns
``o_rsp_valid``, ``o_rsp_rdata`` and ``o_rsp_poison`` in cycle ``t + SPM_RD_LAT``
(``SPM_RD_LAT = 3``) with no backpressure, so responses of a port are in request order.
Writes have no response; ``o_wr_pend`` (below, Write error reports pending) says per port
that a granted write may still raise an error report. ``o_rsp_rdata`` and
``o_rsp_poison`` are driven from the bank return registers through a bank-select
multiplexer (``SPM_BANKS``:1).

Banks and storage
-----------------

Banks are word-interleaved: bank = ``addr[spm_bank_w-1:0]``, bank-local word address =
the remaining upper bits; each bank holds ``spm_bank_depth(CFG)`` words (2048 or 1024).
A bank has one ``ri_ram_1p`` per sub-word (4 or 1), 73 bits wide, storing
``{check[7:0], poison, data[63:0]}`` (Numerics chapter, SECDED codes). Each sub-word RAM has
its own enable and write enable, so no write mask is needed and a read-modify-write can
read some sub-words while writing others in the same cycle. Each sub-word RAM maps to two
fakeram7_2048x39 macros side by side in both configurations (the wrapper's fewest-macros
choice, common cells chapter): 128 macros at Vision-inference, 8 at Sensor-hub, where a
1,024-word bank uses half of each macro's words.

Write codewords are encoded once per port (``ri_secded_enc`` over ``{poison, data}``),
in parallel with the arbitration, and the bank crossbar selects the granted port's
codewords (one-hot AND-OR). Eight port encoders per sub-word are fewer than one per bank,
and the encoder is off the arbiter-to-RAM path.

Arbitration
-----------

Each bank has one ``ri_spm_arb`` over nine requesters: the eight ports and the scrubber
(``SPM_P_SCRUB``). A requester requests a bank when its valid is high and its address
selects that bank; the bank is unavailable (no request eligible) while a read-modify-write
is in progress. While the bank's error queue lacks room for one more report (below, Error
reports: error-queue room), only a request known to read nothing is eligible: a write
whose sub-words are all full or untouched that already waited in the previous cycle
(``rq_nord_r`` of ``ri_spm_top``: the decode of the write flag and strobes registered
while the request waits; the request is unchanged since, so it still holds). A read, the
scrubber's read, a write with a partial sub-word, and any request in its first cycle
are not eligible then. So no path runs from the write flag or strobes to
``o_req_ready``.

Fixed priority, highest first:

===== =========== ===============================
rank  requester   traffic
===== =========== ===============================
1     WVAL0       weight values (even fresh words), column indices
2     WVAL1       weight values (odd fresh words), column indices
3     WMETA       weight pointers and headers
4     WIN         activation window fill
5     VPP_RD      post-processor parameters and residuals
6     VPP_WR      post-processor output writes
7     DMA_WR      DMA load writes
8     DMA_RD      DMA store reads
9     SCRUB       scrubber
===== =========== ===============================

Starvation counters (``ri_spm_starve``): one counter per requester (a requester addresses
one bank at a time) counts the consecutive cycles in which the requester is valid and not
granted; a grant or a withdrawn request clears it, and it saturates at 255. The
starvation limit is ``i_csr.starve_limit`` registered in ``ri_spm_top``
(``starve_lim_r``): a new value is in force from the core cycle after it arrives on
``i_csr``, 0 in the first cycle after reset. A requester whose count is at least the
limit is *promoted*: it has waited
``starve_limit`` cycles and is promoted from its next waiting cycle on. The promoted flag
is a compare on the registered count, so no path runs from the grant back into the
arbiter. A promoted requester wins over every requester that is not promoted; promoted
requesters of one bank share it round-robin (``ri_rr_arb``, pointer advanced on each
promoted grant). ``starve_limit = 0`` promotes every request at once: pure round-robin.

Starvation bound. Let ``L = starve_limit`` and ``B = 3`` (cycles a read-modify-write keeps
the bank unavailable after its grant). A request that is held until accepted waits at most

  ``L + B + (N - 1) * (1 + B) = L + 35`` cycles (``N = 9`` requesters),

because it is promoted after ``L`` waiting cycles; the bank may then still be busy with a
read-modify-write for ``B`` cycles; and round-robin lets each of the other ``N - 1``
promoted requesters in at most once, each grant possibly a read-modify-write. A granted
requester is no longer promoted (its counter clears), so it cannot overtake again before
waiting ``L`` cycles; write-backs never take a cycle from a promoted requester. Cycles in
which the bank lacks error-queue room and the request is not known to read nothing are
not counted in the bound: they occur only while the bank has a report queued, and their
number is set by how fast the report merge takes the reports of all banks (one per
cycle), not by the arbitration. The top-level assertion ``a_bounded_wait`` checks the
bound for every requester (against the largest limit in force during the wait),
counting the waiting cycles in which the requester's bank had error-queue room or the
request was known to read nothing.

Read pipeline and latency
-------------------------

==================== ==========================================================
cycle                bank activity for a read granted in cycle t
==================== ==========================================================
t                    arbitration, crossbar, RAM enable and address (every sub-word)
t + 1                RAM output captured in the RAM output register
t + 2                SECDED decode and correction of each sub-word into the return
                     register (corrected data, poison OR uncorrectable, flags, syndrome)
t + 3                ``o_rsp_valid`` at the port; correction outcome: corrected-read
                     count, write-back push, error report
==================== ==========================================================

The pipeline never stalls and carries at most one read per stage, so its fixed latency
cannot be disturbed by other traffic. The returned poison of a sub-word is its stored
poison, or 1 when the sub-word is uncorrectable; the returned data is the corrected data
(for an uncorrectable sub-word, the data as stored).

Writes and read-modify-write
----------------------------

* A sub-word whose eight strobes are all set is written in the grant cycle with the
  port's codeword; its poison is ``i_req_wpoison`` for that sub-word.
* A sub-word with no strobe is not touched.
* A sub-word with some strobes (partial) is read-modify-written:

  ============ ============================================================
  cycle        activity for a write with partial sub-words granted in t
  ============ ============================================================
  t            full sub-words written; partial sub-words read
  t + 1, t + 2 read in the RAM output register, then decoded; bank takes no grant
               (the RAM is idle: a write-back may use it)
  t + 3        merge (written bytes from the request, the rest from the corrected
               read), re-encode, write the partial sub-words; no grant
  t + 4        bank available again
  ============ ============================================================

  The merged poison is the old poison (or uncorrectable) OR the new poison of the
  sub-word: the untouched bytes keep whatever poison they had. The read half of a
  read-modify-write travels down the same pipeline as a read but returns nothing, so it
  occupies its own slot and does not change any port's latency. A corrected error on
  the read half is counted and fixed by the write itself; an uncorrectable one is
  reported and leaves the merged sub-word poisoned.

A write with no strobe at all is accepted and changes nothing.

Correct-on-read and write-back
------------------------------

When a read (port or scrubber) finds a corrected or uncorrectable sub-word, cycle t+3
pushes a write-back entry into the bank's queue (``ri_spm_wbq``, 2 entries): word address,
corrected ``{poison, data}`` of every sub-word, the sub-words to rewrite (those corrected
or uncorrectable) and an uncorrectable flag. The queue writes its head with fresh check
bits (the bank encoder, shared with the read-modify-write merge) in a cycle in which the
bank grants no requester and performs no read-modify-write write: an idle cycle or a
read-modify-write's idle cycles. An uncorrectable sub-word is rewritten with poison set,
a clean poisoned codeword, so later reads return it poisoned without an error.

Drop rule. Every requester write granted to a bank (with at least one strobe) marks as
stale every queued entry of the same word and every read of that word still in the bank
pipeline. A stale entry is dropped (popped without a RAM access) and a stale read pushes
no entry. A write-back therefore never overwrites data written after its read. In
particular, when the scrubber reads a word and DMA writes it while the scrub read is in
flight or its write-back is queued, the DMA data stays. A read that follows a write sees
the written data, because the write occupies the RAM in its grant cycle.

When the queue is full it takes the next cycle from requesters that are not promoted
(``i_wb_force``), never from promoted ones. If it is still full when another correction
arrives, that correction is not queued (the read still returns corrected data, the
correction is counted, and the next read of the word corrects it again).

A read of a word whose live entry is already queued pushes no second entry.

Error reports and corrected-read count
--------------------------------------

An uncorrectable word is reported once on ``o_err``: class ``ERR_SPM_UE``, source
``SRC_SCRUB`` for a scrubber read and ``SRC_SPM`` otherwise, ``addr`` = byte address of
the word (word address times the word bytes), and ``info``:

=========== ================================================================
bits        field
=========== ================================================================
``[31:20]`` 0
``[19:16]`` requester whose read found the word: the port index ``SPM_P_*``
            (0..7) of the read or of the write whose read half (read-modify-
            write) found it, or ``SPM_P_SCRUB`` (8) for a scrubber read
``[15:8]``  syndrome of the lowest uncorrectable sub-word
``[7:0]``   index of the lowest uncorrectable sub-word
=========== ================================================================

The requester travels with the read down the pipeline (t..t+3) and into the error queue
entry. The command processor uses it to charge a report to the command whose
post-processor jobs made the read (``SPM_P_VPP_RD``, ``SPM_P_VPP_WR``) while two commands
are in flight (errors chapter, Two commands in flight).

Reads of the same bad word that were already in flight do not report again: a read is not
reported when an uncorrectable entry of the word is queued, or when that word's write-back
was written or dropped while the read was in the pipeline. Each bank queues reports in an
``ri_fifo`` of ``SPM_RD_LAT + 1`` (4) entries; a round-robin arbiter over the banks moves
one report per cycle into the ``o_err`` register (one cycle later).

Error-queue room. No report is ever dropped. Every read in flight (the reads granted in
the three cycles before, in p1..p3) may push a report in its t+3, and the queue may pop
none meanwhile, so a request that reads the RAM is granted only when

  ``queued reports + reads in flight < SPM_RD_LAT + 1``

(``o_rd_room`` of the bank, from the queue's count register and the pipeline valid
registers). Without room the bank grants only requests known to read nothing
(Arbitration), so every read it grants had room (``a_errq_hold``, and ``a_req_rd``: a
request taken as reading nothing reads nothing). Then queued reports plus reads in
flight never exceed the depth (``a_errq_bound``) and every push finds room
(``a_errq_room``). Nothing waits on itself: room lacks only while a report is queued;
the report merge takes a queued report of the bank within ``SPM_BANKS`` cycles
(round-robin over the banks, and ``o_err`` is a register with no backpressure), and the
reads in flight leave the pipeline within three cycles, so room returns within a bounded
time and a held request becomes eligible again. Cost: with an empty queue the three
reads in flight leave room, so every request is eligible as without the rule and a bank
reads back to back while no uncorrectable word is found. With one report queued and
three reads in flight, the bank holds for a cycle every request not known to read
nothing;
when uncorrectable words are found faster than the merge takes them (more than one report
per cycle over all banks, or one bank losing the round-robin), each bank's reads slow to
the rate at which its reports leave, and writes that read nothing still go on from their
second waiting cycle. The unit
test ``spm_errstorm_*`` drives that case (every read and read-modify-write of a burst on
uncorrectable words, all ports at once): every report arrives with its requester, and the
queues are full in 186 (Vision-inference) and 3 (Sensor-hub) bank-cycles of the run.

``o_ce`` pulses once per read (port, scrubber or read-modify-write) that corrected at
least one sub-word. Corrections from several banks in one cycle are added into an 8-bit
saturating pending count that drains one pulse per cycle, so none is lost unless more
than 255 are pending. ``o_ce`` is high in the cycles after the correction cycle.

Write error reports pending
---------------------------

A write can raise an error report after its acceptance: the read half of a
read-modify-write finds an uncorrectable sub-word in t+3, and its ``ERR_SPM_UE`` report
(source ``SRC_SPM``, the word's address) leaves ``o_err`` some cycles later, behind the
bank's error queue and the round-robin report merge. A command's completion record must
wait for it (errors chapter: an uncorrectable word makes the command POISONED, or aborts
it under its policy), so ``o_wr_pend [SPM_PORTS-1:0]`` tells the command processor, per
port, that a report of one of the port's writes may still come:

* ``o_wr_pend[p]`` is high in cycles t+1, t+2 and t+3 after a write of port ``p`` with
  at least one partial sub-word was granted in t (the bank's read-modify-write busy
  count and the requester index registered at the grant);
* then, if the read half is uncorrectable and its report is queued, while the report is
  in the bank's error queue (a per-requester count of the queued write reports: in at the
  push, out at the pop; each queued report carries a write flag and the requester) and
  in the cycle the report is on ``o_err`` (the write flag and requester registered with
  ``o_err``); the queue always takes the report (Error reports, error-queue room), so
  every write report is counted;
* so it is continuous from the cycle after the grant to the cycle the last such report is
  on ``o_err``, and it falls in the cycle after that report left ``o_err``, no earlier.

A write whose sub-words are all full or all untouched reads nothing and raises no report:
it never makes its port pending. The grant cycle itself is not covered (``o_wr_pend`` is an
OR of registers, with no path from the requests): a requester reports its work done, or
idle, only after its last write was accepted (interfaces chapter, Scratchpad requester
ports), that is in the grant cycle's successor at the earliest, when ``o_wr_pend`` is
already high.

Consumer timing. The command processor registers every unit report before it classifies
it, and it takes a port as idle for the record only while ``o_wr_pend`` of the port is low
(DMA_WR for the DMA engine, VPP_WR for the post-processor). A report on ``o_err`` in cycle
c is in the command processor's input register in c+1, the first cycle in which the port
can look idle, so it is classified for the command while the command is still waiting
for its record. Scrubber reports and reports of reads never make a port pending.

Scrubber
--------

While ``i_csr.scrub_en`` is set, ``ri_spm_scrub`` requests a read of the next word every
``i_csr.scrub_interval`` cycles: the first request ``scrub_interval`` cycles after enable,
each later one ``scrub_interval`` cycles after the previous grant (0 and 1 both mean
back-to-back). The word address counts through the whole scratchpad (all banks) and wraps;
it is kept while the scrubber is disabled, so a full pass takes ``spm_words * interval``
cycles plus arbitration waits. The request enters the addressed bank's arbiter as the
lowest-priority requester with its own starvation counter, so it is served within the
same bound. The read corrects, counts and reports like any read; it returns no data.

Error injection
---------------

When ``i_csr.inj_arm`` is set and ``i_csr.inj_target == INJ_SPM``, the next requester
write with at least one strobe (every such write with ``inj_every``) stores its first
written sub-word (lowest index with a strobe) with the mask XORed into the 73-bit codeword:
mask bit ``i`` flips codeword bit ``i`` (data 0..63, poison 64, check 65..72). A full
sub-word is flipped in the grant cycle, a read-modify-written one in its merge cycle t+3.
When writes are granted in several banks in one cycle, a single-shot injection goes to the
lowest-numbered bank. ``o_inj_done`` pulses (registered) in the cycle after each applied
injection. After a single shot no further injection happens until ``inj_arm`` has been
cleared and set again, so the register file's delay in clearing ``inj_arm`` cannot cause
a second one. ``inj_mask`` is 73 bits wide (registers INJ_MASK_LO, INJ_MASK_HI and
INJ_MASK_X), so data, poison and check bits can all be flipped.

Timing
------

Request path between units. The arbitration is the only logic between a requester's
registers and its ready: ``o_req_ready[p]`` is the OR over the banks of the bank grants
of port ``p``, each grant a function of the bank-select compare of the port's address
bits, the bank's availability register, the error-queue room and the registered
read-nothing flags (Arbitration), the promoted flags (compares of the registered counts
with the registered limit) and the arbiter (fixed-priority chain, round-robin among
promoted requesters); of the request's own fields only its valid and address enter it.
Every requester must drive ``i_req_valid`` and ``i_req_addr`` from registers and keep
the logic it hangs on ``o_req_ready`` short (a register enable and a 2:1 select), so the
cycle holds the requester's clock-to-output, the arbitration and the requester's
register setup. The scrubber's request (``ri_spm_scrub``) is its valid and address
registers; the activation window's (SPM_P_WIN) is the head register of its request
queue (activation window chapter, Request queue).

Inside the bank, the cycle of the request is the longest: bank decode of the address,
nine-way arbiter (fixed priority, round-robin and promotion select), one-hot crossbar,
then the RAM address, enables and data, plus the stale compare of the granted address
and ``o_req_ready``. The port encoders run in parallel with the arbiter; the single-shot
injection adds a priority chain over the banks' write grants and one XOR before the RAM
data pins. The RAM output is registered before the decoder; the decode of 73 bits (an
8-bit syndrome tree, column match, correction XOR) fills the next stage alone. The
read-modify-write merge and re-encode run from the return register to the RAM in t+3.

Synthesis (``make synth``): cells, macros (two ``fakeram7_2048x39`` per sub-word RAM),
area and setup slack of both configurations: README, synthesis table. The worst path of
both runs from ``i_req_valid`` through the bank select, the arbiter and the OR over the
banks' grants into ``o_req_ready`` (19 logic levels at Vision-inference, 16 at
Sensor-hub); the unit has 27,332 (Vision-inference) and 2,614 (Sensor-hub) flip-flops.
The flow's input-to-output report lists two port pairs, both into ``o_req_ready`` and
both listed in ``syn/io_paths_allowed.txt``: from ``i_req_valid`` and from
``i_req_addr`` (+178.8 ps at Vision-inference, +355.1 ps at Sensor-hub), the bank
arbitration of the request cycle.

Assertions
----------

================== ====== ===========================================================
assertion          module property
================== ====== ===========================================================
a_bank_onehot      top    at most one grant per bank per cycle
a_grant_onehot     bank   at most one grant per cycle
a_onehot           arb    at most one grant per cycle
a_bank_req         top    no grant without a request to that bank
a_grant_req        bank   no grant without a request (also in the arbiter)
a_one_bank         top    a requester is granted by at most one bank
a_bounded_wait     top    every wait ends within ``starve_limit + 35`` cycles
a_rsp_latency      top    a read accepted in t responds in t + SPM_RD_LAT
a_rsp_requested    top    no response without a read accepted SPM_RD_LAT cycles before
a_ready_valid      top    no ready without valid
a_prom_first       arb    a promoted requester is never passed over
a_work_conserving  arb    requests and no forced write-back give a grant
a_rmw_blocks       bank   no grant while a read-modify-write is in progress
a_rmw_write        bank   the merge write is aligned with its read in t+3
a_one_access       bank   write-back and merge write never share a grant cycle
a_wb_not_stale     bank   a stale write-back is never written
a_stale_mark       wbq    a granted write marks the queued entry of its word
a_no_overflow      wbq    no push into a full queue
a_inj_single       top    a single-shot injection is applied once
a_inj_armed        top    no injection unless armed for the scratchpad
a_err_class        top    reports carry ERR_SPM_UE and an SPM source
a_ce_drain         top    the corrected-read count drains one per cycle
a_pend_report      top    a port is pending while its write report is on ``o_err``
a_rmw_pend         bank   a read-modify-write makes its requester pending after the grant
a_wpend_range      bank   the queued write-report count stays within the queue depth
a_wpend_pop        bank   no write report leaves the queue that was not counted
a_errq_room        bank   a report is never pushed into a full error queue
a_errq_bound       bank   queued reports plus reads in flight stay within the depth
a_errq_hold        bank   without error-queue room only requests known to read nothing
                          are granted
a_req_rd           bank   a granted request known to read nothing reads nothing
a_nord_hold        top    a waiting request known to read nothing still reads nothing
a_rmw_port         bank   a read-modify-write's read half carries its requester in t+3
================== ====== ===========================================================

The cover point ``c_errq_full`` (bank) marks a full error queue.

Known limitations
-----------------

* A correction that arrives while the bank's write-back queue is full and a promoted
  requester holds the bank is not written back (it is corrected again on the next read).
* Two uncorrectable errors in the same word within a few cycles, with a write between
  them, can be reported once instead of twice.
* A reset during a read-modify-write loses the merged write.

What was run
------------

Verilator 5.052 ``--lint-only -Wall`` (with the project waiver file), slang and the
Verible format check on both configurations, with no warning from the unit's files; Yosys
``read_slang`` with the latch, loop and driver checks on both configurations. A smoke
simulation that is not part of the repository ran on both configurations: random traffic
on all ports against a memory model, directed correctable and uncorrectable injection
(full and partial writes), a scrubber pass, back-to-back reads of an uncorrectable word,
random traffic with a single-bit injection on every write and the scrubber running, and
one bank hammered by every port with ``starve_limit`` 2 and 0 (longest wait observed:
``starve_limit + 21`` cycles). The unit testbench is written from this specification.

The next two paragraphs are of earlier RTL of this unit, before ``o_req_ready`` lost its
paths from the write flag, strobes and ``i_csr``.

With the write-report pending flag: the unit testbench (``dv/unit/spm``, 14 tests, both
configurations, including ``spm_wrpend_*``) passes; on a copy with the ``err_r`` term of
``o_wr_pend`` removed, ``spm_wrpend_sen`` fails (the bench's check and
``a_pend_report``). On a copy of the tree whose command processor also waits for the
idle terms before a record that did not abort, the Sensor-hub top-level tests pass
except ``err_fifo_ctrl_s``, ``err_fifo_data_s``, ``err_fifo_res_s`` (they name FIFOs by
their earlier IDs) and the known ``err_race_count_s``; ``err_rmw_ue_s`` and
``err_rmw_ue_long_s`` pass there. ``perf_conv1x1_v`` passed with that RTL (97.7 %, 16,765
cycles; 58.7 % sparse).

With the error-queue room rule and the requester field: the unit testbench (16 tests,
both configurations, ``spm_errstorm_*`` included) passes; every test predicts each
report and checks its requester field, and none may be missing. On a copy with the
earlier scratchpad RTL (2-entry queues, no requester field) ``spm_errstorm_*``,
``spm_inject_*`` and ``spm_wrpend_*`` fail: the requester field is 0, and after the three
rounds of ``spm_errstorm`` 64 (Vision-inference) and 51 (Sensor-hub) of the 144 predicted
reports are missing. Verilator ``-Wall`` and slang lint of both configurations pass.
At the Sensor-hub top level, 48 tests of the error paths, the scrubber, command overlap
and residual add passed with that RTL (``err_race_count_s``, a known issue, fails as
before), and ``spmerr_ovl_s`` passes (the report of the earlier command's post-processor
read comes after the later command started and before the earlier command's record, and
is charged to the earlier one). ``spmerr_burst_s`` fails on its race check only: every one
of the 360 reports (128 read-modify-writes, 232 scrubber reads) comes once with its
requester and the load's record is POISONED with SPM_UE, and a bank held more than two
reports 232 times (what the earlier 2-entry queue dropped), but no bank queue was full
(at most 3 of 4; also with ``+SLIM=0`` and ``+NR=512``), probably because the merge serves
each of the 4 Sensor-hub banks within 4 cycles and the traffic gives no bank three
reporting reads in a row (not analysed further).
The unit testbench (``dv/unit/spm/tests.list``) models the starvation limit in force one
cycle after it is written, and its ``errstorm`` test fails unless writes that read
nothing are granted while their bank holds its reads for error-queue room. The
Vision-inference and Sensor-hub top-level tests of the scratchpad (``spmerr_*``,
``scrub_*``, ``err_secded``, ``err_rmw_ue``, the performance tests) run in ``make test``;
``make regress`` has not run on this RTL.
