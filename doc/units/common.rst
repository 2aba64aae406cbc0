Common cells
============

The common cells in ``rtl/common`` are the only place where synchronizers, reset
synchronizers, clock gates and RAM arrays appear; every other unit instantiates them.
``rtl/common/common.f`` lists them, ``ri_secded_pkg`` first. All clocked cells use
``i_clk`` and a synchronous active-low ``i_rst_n``, except ``ri_reset_sync`` (see below)
and the RAM wrappers (no reset). Every cell checks its parameters at elaboration with
``$error`` and carries its assertions at the end of the module, outside synthesis.

Cell summary
------------

============== ====================== ============================================
cell           latency                function
============== ====================== ============================================
ri_sync        STAGES cycles          multi-flop synchronizer of level signals
ri_reset_sync  assert 0, release      reset synchronizer, asynchronous assertion,
               STAGES cycles          synchronous release, scan bypass
ri_hs_cdc      2-3 destination cycles one-word request/acknowledge CDC
               forward, 2-3 source
               cycles back
ri_fifo        1 cycle                first-word fall-through FIFO, optional parity
ri_reg_slice   1 cycle                full-throughput valid/ready register slice
ri_ram_1p      1 cycle read           single-port synchronous RAM wrapper
ri_ram_1r1w    1 cycle read           1R1W synchronous RAM wrapper, old data on a
                                      same-address read
ri_clk_gate    next rising edge       latch-based clock gate wrapper
ri_secded_enc  combinational          Hsiao SECDED check-bit generator
ri_secded_dec  combinational          Hsiao SECDED syndrome, correction, CE/UE
ri_parity      combinational          even parity (XOR of all bits)
ri_rr_arb      combinational grant    round-robin arbiter
ri_popcount    combinational          set-bit count, balanced adder tree
ri_lzc         combinational          leading-zero count from the MSB, tree
============== ====================== ============================================

Synchronizers and reset
-----------------------

``ri_sync`` is a chain of ``STAGES`` (at least two) flops per bit, reset to zero. Bits are
synchronized independently: a multi-bit input must change one bit at a time (Gray code)
or be qualified by a synchronized handshake. It is the mapping point for a synchronizer
cell.

``ri_reset_sync`` is the one cell with an asynchronous reset: its flops clear as soon as
``i_rst_n`` falls, with no clock, so a reset pulse that no clock edge of the domain sees
is still caught; ``o_rst_n`` rises on the ``STAGES``-th rising edge after ``i_rst_n``
rises. ``i_test_en`` passes ``i_rst_n`` straight through so scan controls the reset. The
domain's flops use the output as a synchronous reset: its assertion may fall between
clock edges, but it stays low for at least ``STAGES`` edges, so every flop has taken its
reset value before release.

Handshake CDC (ri_hs_cdc)
-------------------------

Two-phase request/acknowledge synchronizer for one ``WIDTH``-bit word at a time.

* Source: ``o_src_ready`` is high when the request toggle equals the synchronized
  acknowledge toggle (no word in flight) and the source side is out of reset. An
  accepted word is stored in a source register and the request toggle flips.
* Destination: ``o_dst_valid`` is high while the synchronized request toggle differs
  from the acknowledge toggle. ``o_dst_data`` is the source register itself: it has been
  stable for at least two destination cycles when ``o_dst_valid`` rises and stays stable
  until the acknowledge returns, so the data bus needs no synchronizer (a CDC tool sees a
  bus qualified by a synchronized control). Taking the word flips the acknowledge toggle.
* Throughput: one word per round trip (about two destination plus two source cycles).
* Reset: both sides must be reset together, otherwise the toggles disagree and a word is
  delivered twice or lost. The user resets each side with the other side's reset
  synchronized into it (``ri_ras_top`` does this).
* Assertions: source word held stable until accepted; source register stable in flight;
  destination word held until taken; a taken word is not delivered again.

FIFO (ri_fifo)
--------------

Flop-array FIFO of ``DEPTH`` (at least 1) entries, first-word fall-through: the oldest
entry is on ``o_pop_data`` whenever ``o_pop_valid`` is high. ``o_push_ready`` is low only
when full; a push and a pop in the same cycle are both taken, so a FIFO of depth two or
more sustains one word per cycle. ``i_flush`` empties it in one cycle and wins over a
push in the same cycle. ``o_count`` is the number of entries held.

With ``PARITY = 1`` each entry stores one even-parity bit computed at the push;
``o_parity_err`` is high in the cycle an entry whose data and parity disagree is popped
(it is combinational from the entry and ``i_pop_ready``). The FIFO has no injection
input: a unit that must inject a parity error does so on its own push data after its own
parity, or through a change of the cell ports.

Assertions: no push when full, no pop when empty, count within depth, pointers equal at
empty and full, flush empties, popped data known.

Register slice (ri_reg_slice)
-----------------------------

Valid and data are registered; ``o_ready = !o_valid || i_ready``, so the slice accepts a
new word in the cycle the held one leaves (full throughput). The ready path is
combinational from ``i_ready``. Assertions: output held until taken; accepted word
appears at the output.

RAM wrappers (ri_ram_1p, ri_ram_1r1w)
-------------------------------------

Behavioural synchronous RAMs on one clock: a read returns its word one cycle later on
``o_rdata``, which holds until the next read; no reset, no initial contents (an unwritten
word reads unknown in four-state simulation). ``ri_ram_1r1w`` returns the old word when a
read and a write hit the same address in one cycle. Callers register ``o_rdata`` before
ECC decode.

Technology mapping: each wrapper has a ``g_macro`` generate branch taken for arrays of
more than 4,096 bits (``MACRO_MIN_BITS``). That branch is the place where synthesis maps
the array to ASAP7 macros: fakeram (one-port, no write mask) for ``ri_ram_1p``,
fakeregfile (1R1W) for ``ri_ram_1r1w``, tiled in depth with a registered read-select and
in width side by side. The mapping is not done yet: the branch holds the same
behavioural model as the flop branch ``g_flops``, so the synthesis flow, which refuses
memories over 4,096 bits, cannot take the large arrays until it is written.

Assertions: enables known; addresses known and below ``DEPTH`` when used.

Clock gate (ri_clk_gate)
------------------------

A latch transparent while ``i_clk`` is low captures ``i_en || i_test_en``; ``o_gclk`` is
``i_clk`` AND the latch, so the gated clock only carries whole high phases. This is the
mapping point for the ASAP7 integrated clock-gating cell and the only intended latch of
the design.

SECDED (ri_secded_pkg, ri_secded_enc, ri_secded_dec)
----------------------------------------------------

``ri_secded_pkg::check_bits(DW)`` is the smallest ``r`` with ``2^(r-1) - r >= DW`` odd-weight
columns of weight three or more: 8 for the 65-bit scratchpad sub-word (64 data + poison),
7 for the 33-bit accumulator word. ``hsiao_col(DW, i)`` is the column of data bit ``i``:
the ``r``-bit values of weight 3 in increasing numeric order, then weight 5, and so on,
one per data bit starting at bit 0 (column 0 is 0x07, column 1 0x0B; for ``DW = 65`` the
56 weight-3 columns are followed by 0x1F, 0x2F, ...). Check bit ``j`` has the unit column
``1 << j``. The functions run at elaboration only; no table is generated.

* Encoder: check bit ``j`` is the XOR of the data bits whose column has bit ``j`` set.
* Decoder: syndrome = recomputed check bits XOR stored check bits. Zero: no error. Equal
  to a data column: that bit is flipped (``o_ce``). A unit column: a check bit flipped,
  data unchanged (``o_ce``). Anything else (even weight, or an odd weight that is no
  column): ``o_ue``, data returned as stored. ``o_syndrome`` goes to the error log. Every
  single-bit error is corrected and every double-bit error detected.
* Timing: the decoder is an XOR tree of depth ``log2(DW)`` plus an ``r``-bit compare per
  data bit; it fits one stage behind the registered SRAM output.

Arbiter (ri_rr_arb)
-------------------

A one-hot priority pointer (reset: requester 0) marks the requester with the highest
priority. The grant is the lowest requesting index at or above the pointer, or, if none,
the lowest requesting index overall (two lowest-set-bit operations). When ``i_advance``
is high with a request present, the pointer moves to the requester after the granted one,
so each requester waits at most ``N - 1`` grants. With ``i_advance`` low the grant holds
while its request does. Assertions: one-hot grant, grant only on request, some grant
whenever there is a request, index agrees with grant, pointer one-hot.

Popcount and leading-zero count
-------------------------------

``ri_popcount`` sums the bits in a balanced binary tree (``log2(WIDTH)`` adder levels,
padding bits zero). ``ri_lzc`` combines (all-zero, count) pairs in a binary tree: a node's
count is its upper half's count, or the upper half's width plus the lower half's count
when the upper half is zero; an input padded to a power of two gets a one below its LSB,
so a zero input counts exactly ``WIDTH``. ``o_zero`` flags a zero input. Both check their
result against ``$countones`` or the leading one in simulation.

Verification
------------

The common cells have unit tests of their own (see the test plan), written from this
chapter, and are exercised by every unit that uses them.
