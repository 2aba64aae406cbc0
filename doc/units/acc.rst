Reduction and accumulator buffer
================================

``ri_acc_top`` merges the products of a slot group into the row sums of its output
channels and read-modify-writes them into an accumulator entry. It accepts one group per
cycle and never stalls. Sub-blocks, one file each in ``rtl/acc``:

============== ==========================================================================
module         function
============== ==========================================================================
ri_acc_red     segmented reduction network (masked adder tree per row and lane)
ri_acc_rmw     read-modify-write pipeline, forwarding, valid bits, bank full, injection
ri_acc_mem     two banks of ``ACC_ROWS`` ``ri_ram_1r1w`` macros, read-port sharing
ri_acc_drain   drain port: read, register, SECDED decode, register
ri_acc_ecc_dec SECDED decode of a whole entry with an error summary
============== ==========================================================================

Reduction network
-----------------

For pixel lane ``p`` and row ``r`` the network sums the products of the valid slots whose
row tag is ``r`` and ORs their poison bits. Each slot's product is masked into the row its
tag selects, then a binary adder tree per (row, lane) adds pairs level by level. An INT8
product is an 8 x 8 bit signed value sign-extended to 32 bits, so it is exact in 16 bits;
level ``l`` of the tree is ``16 + l`` bits wide and the root (21 bits for 32 slots) is
sign-extended to 32 bits, which equals the INT32 wrapping sum. An assertion checks that
every valid product is a sign-extended 16-bit value. Registers follow every second level
and the last one:

================ ================= ================== =========================
configuration    slots (levels)    registered levels  ``RED_LAT`` (cycles)
================ ================= ================== =========================
Vision-inference 32 (5)            2, 4, 5            3
Sensor-hub       4 (2)             2                  1
================ ================= ================== =========================

Read-modify-write pipeline
--------------------------

Stage numbers count cycles after the group enters (stage 0, the cycle its products and
group information are on the ports). ``U = max(RED_LAT, 3)``, ``W = U + 1``; both
configurations have ``U = 3``. Sensor-hub delays the row sums by two registers to meet
``U``.

======= =========================================================================
stage   action
======= =========================================================================
U-3     RAM read of the group's entry in its bank; the entry's valid bit is sampled
U-2     RAM output of that bank selected, or a forwarded write word (below); registered
U-1     SECDED decode of the registered word (``ri_acc_ecc_dec``), or the write-stage
        value; registered. Errors of a RAM word that is used are reported here.
U       old value = adder-loop forward, decoded word or zero (entry not valid);
        new = old + row sum (32-bit wrap), poison = old poison OR row poison; registered
W       SECDED encode of every word, injection, RAM write of the whole entry, valid bit
        set, bank full set for a ``pg_last`` group
======= =========================================================================

The INT32 accumulate loop is one 2:1 forwarding mux and one 32-bit adder between two
registers; the forwarding select is resolved one cycle earlier from registered fields.
SRAM output is registered before the decoder. The encoder sits in the write stage in
front of the RAM write port.

Forwarding cases
~~~~~~~~~~~~~~~~

The RAM returns the old entry for a read in the cycle of a write to it, and a group reads
its entry three cycles before it adds. Let group H update the same entry as the later group
G, and let G be at stage U in cycle ``c``. H's write cycle ``c_w`` decides the path:

========= ====================== ==========================================================
``c_w``   where G is then         how G sees H's value
========= ====================== ==========================================================
c         U (adder)               adder-loop forward from the write-stage register
c-1       U-1 (decode)            decode register loaded with the write-stage value
c-2       U-2 (RAM output)        RAM output register loaded with the encoded write word
c-3       U-3 (RAM read)          the write of that cycle is held one more cycle in the
                                  last-write register and loaded at U-2 instead of the RAM
                                  output (a newer match of the write stage wins)
<= c-4    --                      the RAM read returns it
========= ====================== ==========================================================

In every case the newest write wins, so every update sees every earlier one and no
product is dropped or reordered. Forwarded words are clean (taken before injection) and
report no ECC error; a RAM word replaced by a forwarded one is not reported either. In
simulation a shadow copy of every entry's last written value checks the old value of
every update (``a_fwd_shadow``), and cover properties count each forwarding path.
Marker groups read and write nothing; they travel the same stages and set the bank's
full flag at W, so ``o_bank_full`` rises after every earlier write of the pixel group.

ECC and injection
-----------------

Each word is ``{check[6:0], poison, data[31:0]}``, SECDED (Hsiao, 7 check bits) over
data and poison, encoded by ``ri_secded_enc``. A read is decoded only when the entry's
valid bit is set: an entry never written returns zero and reports nothing (its RAM
contents are undefined). A corrected word is used as corrected; an uncorrectable word is
returned (drain) or added (update) with its poison bit set, and the write-back of an
update stores it as a clean poisoned word, so it is not reported twice.

* ``o_ce``: one pulse per corrected word read. Several corrections in one cycle (both
  paths, several words of an entry) wait in a 16-bit saturating counter and leave one per
  cycle.
* ``o_err``: one report per entry read that finds an uncorrectable word, for the
  lowest-numbered such word: class ``ERR_ACC_UE``, source ``SRC_ACC``, ``addr = bank *
  acc_entries + entry``, ``info = {syndrome [15:8], word index r * NUM_LANES + p
  [7:0]}``. Registered, one cycle after the decode stage. ``o_err`` carries one report
  per cycle, and the update and drain paths can both report in one cycle, so a second
  report waits in a pending register and leaves in the next cycle. Order: the pending
  report (the oldest) first, then the update path, then the drain path; the pending
  register is always sent in the cycle after it was loaded. When both paths report in
  the cycle the update report leaves, the drain report follows one cycle later; a report
  that finds the pending register occupied is delayed by one cycle. Only when the
  pending register, the update path and the drain path all hold a report in one cycle
  (for instance, uncorrectable words on both paths in two consecutive cycles) is the
  drain report merged into the pending one: the same class and source leave in that cycle and the
  next, so the error log's capture and MULTI and the command's status and abort are as
  if it had been sent; its address and detail are not kept. A flush does not clear the
  pending register.
* Injection: with ``inj_arm`` and ``inj_target == INJ_ACC`` the next entry write (every
  write with ``inj_every``) stores word 0 (row 0, lane 0) with ``inj_mask[39:0]`` XORed
  into its code word (bits 0-31 data, 32 poison, 33-39 check). ``o_inj_done`` pulses one
  cycle after each injected write. A single shot is not repeated while ``inj_arm`` stays
  high.

Banks and the barrier
---------------------

Two banks of ``acc_entries(CFG)`` entries (128 Vision-inference, 32 Sensor-hub), each
made of four ``ri_ram_1r1w`` macros, one per accumulator row, ``NUM_LANES * 40`` bits wide
(640 x 128 and 160 x 32). The read port of a bank serves either the update pipeline or the
drain port; the bank barrier guarantees they never address the same bank in one cycle
(asserted in ``ri_acc_mem``). A bank's per-entry valid bits (flops) and full flag clear on
``i_bank_release`` of that bank.

Drain port
----------

============ ==================================================================
cycle        action
============ ==================================================================
t            request (bank, entry); RAM read; entry valid bit sampled
t+1          RAM output of the requested bank registered
t+2          SECDED decode; invalid entry forced to zero; registered
t+3          ``o_drain_valid``, data and poison (``ACC_DRAIN_LAT`` = 3)
============ ==================================================================

A drained bank is full, so no write can be in flight to it and the drain needs no
forwarding. One request per cycle may be issued.

Flush and idle
--------------

``i_flush`` drops every group in the reduction network and the update pipeline and every
drain in flight, and returns both banks to the allocated state: all valid bits and both
full flags clear. A command that aborts thus never leaves stale partial sums; the
post-processor releases nothing on a flush. ``o_idle`` is high when no group or drain is in
flight.

Assertions
----------

Group information aligned with the products (``i_grp_valid == i_valid``) and with the
row sums at stage U; no group for a full bank; no release of a bank that is not full or
that has a group in flight; no drain of a bank that is not full; no drain and release of
one bank in one cycle; entry index within the bank; INT8 groups only; shadow check of
every update's old value; drain response exactly ``ACC_DRAIN_LAT`` cycles after its
request; the pending error report is sent in the next cycle, and no update-path report
(nor any drain-path report outside the merge case) is lost; cover properties count the
cycles in which both paths report and the merges. The unit testbench's injection tests
run with these assertions on; no test yet checks the report order when both paths
report in one cycle.

Not built in this release
-------------------------

The FP32 accumulate path for BF16 (two-cycle adder with its own forwarding). The group's
``dtype`` travels with it through every stage for that path; a BF16 group is flagged by
an assertion.
