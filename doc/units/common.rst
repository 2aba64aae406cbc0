Common cells
============

The common cells in ``rtl/common`` are the only place where synchronizers, reset
synchronizers, clock gates and RAM arrays appear; every other unit instantiates them.
``rtl/common/common.f`` lists them, ``ri_secded_pkg`` first. All clocked cells use
``i_clk`` and a synchronous active-low ``i_rst_n``, except ``ri_reset_sync`` and
``ri_reset_cross`` (their ``i_rst_n`` is a reset request, see below) and the RAM wrappers
(no reset). Every cell checks its parameters at elaboration with
``$error`` and carries its assertions at the end of the module, outside synthesis.

Cell summary
------------

================ ====================== ============================================
cell             latency                function
================ ====================== ============================================
ri_sync          STAGES cycles          multi-flop synchronizer of level signals
ri_reset_sync    assert 0, release      reset synchronizer, asynchronous assertion,
                 STAGES cycles          synchronous release, scan bypass
ri_reset_cross   assert 2-3, release    another domain's reset request as a level of
                 4-5 cycles             this domain: asynchronous capture, two flops
ri_hs_cdc        2-3 destination cycles one-word request/acknowledge CDC
                 forward, 2-3 source
                 cycles back
ri_fifo          1 cycle                first-word fall-through FIFO, optional parity
ri_reg_slice     1 cycle                full-throughput valid/ready register slice
ri_req_reg       1 cycle                requester output register with a next-request register:
                                        valid and request from flip-flops, ready registered
ri_ram_1p        1 cycle read           single-port synchronous RAM wrapper
ri_ram_1r1w      1 cycle read           1R1W synchronous RAM wrapper, old data on a
                                        same-address read
ri_clk_gate      next rising edge       latch-based clock gate wrapper
ri_secded_enc    combinational          Hsiao SECDED check-bit generator
ri_secded_dec    combinational          Hsiao SECDED syndrome, correction, CE/UE
ri_parity        combinational          even parity (XOR of all bits)
ri_rr_arb        combinational grant    round-robin arbiter
ri_popcount      combinational          set-bit count, balanced adder tree
ri_lzc           combinational          leading-zero count from the MSB, tree
ri_fp32_mul_rnd  combinational          binary32 product: normalization, RNE rounding,
                                        exponent range (see below)
================ ====================== ============================================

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

``ri_reset_cross`` brings a reset request of another clock domain into ``i_clk``'s
domain: a two-stage ``ri_reset_sync`` catches it (its flops clear with no clock, so a
request pulse shorter than an ``i_clk`` period still counts, and stay low until two edges
after the request ends), and a two-flop ``ri_sync`` follows, so ``o_rst_n`` falls and
rises only on ``i_clk`` edges: 2-3 edges after the request falls, 4-5 after it rises (the
larger counts when a synchronizer stage resolves late). The domain uses it as a level,
never as the asynchronous reset of its flops; the capture flops are its only
asynchronous use.
``i_test_en`` reaches the capture stage only. Assertion: every edge that samples the
caught request low is followed two edges later by a low output.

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
* Reset: each side has its own synchronous reset, which must be a flop (or the reset)
  of that side's domain, since it gates ``o_src_ready`` and ``o_dst_valid``
  combinationally. The two resets must be ordered by the user: a source reset that
  clears a set request toggle while the destination runs makes a spurious word, and a
  destination reset that clears a set acknowledge makes one unless the source toggle is
  cleared before the destination leaves reset. ``ri_ras_top`` resets the destination
  side first, the source side once the destination is in reset, and releases the
  destination with the source toggle cleared (RAS and registers chapter, Reset and the
  core-in-reset rule).
* Assertions: source word held stable until accepted; source register stable in flight;
  destination word held until taken; a taken word is not delivered again; a source
  reset clears a set request toggle only while the destination side is in reset
  (checked from the first cycle both sides were in reset together).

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
parity. ``ri_fifo_inj`` decides when: for ``N`` FIFOs with IDs ``BASE ..``, it flips the
data-field or control-field parity of the next write (``inj_mask[4]``) of the FIFO named
by ``inj_mask[3:0]`` while INJ_CTRL is armed with target INJ_FIFO (every write with
``inj_every``), and pulses ``o_inj_done`` the cycle after a single shot; a FIFO of one
field drives both write strobes and ORs both flips. Its users are the command processor
(IDs 0..2), the activation window (IDs 6, 7), the post-processor (IDs 11, 12; ID 11 has
no control field and ties its control strobe low, so a control-field shot aimed at it
stays armed) and the DMA engine (IDs 13..15).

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

Technology mapping: an array of at most 4,096 bits (``MACRO_MIN_BITS``) is flip-flops
(``g_flops``). A larger array (``g_macro``) is tiled from ASAP7 memory macros:
fakeram7 (one port, no write mask) for ``ri_ram_1p``, fakeregfile (one read and one
write port, both macro clocks on ``i_clk``, write mask held all ones) for
``ri_ram_1r1w``.

* Choice: ``macro_pick()`` takes, among the wrapper's candidate macros with at most four
  depth tiles (``MAX_DEPTH_TILES``, so that the read path is the macro's clock-to-output
  delay and one 4:1 select ahead of the caller's register), the one that needs the fewest
  macros, ``ceil(DEPTH / words) x ceil(WIDTH / bits)``, and among those the least total
  Liberty area; the first candidate wins a tie, and elaboration fails when no candidate
  fits. Fewest macros first: each macro is a placement blockage with its halo, pins to
  reach and routing around it, so the macro count, more than the macro area, sets the
  layout's size and the router's memory (the Sensor-hub scratchpad's detailed route ran
  out of memory with 48 small macros). The price is area where a larger macro is only
  partly used (table below). Candidates of ``ri_ram_1p``: fakeram7_2048x39,
  256x256, 64x256, 256x34, 256x32, 128x64; of ``ri_ram_1r1w``: fakeregfile_128x64,
  64x64, 32x46.
* Width: ``NW`` macros side by side share enable and address; the write data is padded
  with zeros to ``NW`` macro widths and the padding bits of the read data are dropped. A
  write always writes the whole word, which is why a caller that needs sub-word write
  enables uses one wrapper per sub-word (the scratchpad's 64-bit sub-words).
* Depth: ``ND`` tiles selected by the high address bits (read and write tile decoded
  separately in ``ri_ram_1r1w``); only the addressed tile is enabled. The tile of the
  last read is kept in a register, loaded by reads only, that selects the output, so
  ``o_rdata`` holds until the next read as long as the macros hold their outputs.
* Macro behaviour: simulation models in ``rtl/common/macros`` (module names = macro names,
  listed in ``common.f``, so every test runs the tiling), written from the pin lists of
  the macros' LEF and Liberty views and the Liberty clock-to-output arc (one-cycle read).
  Two properties the views do not give are assumptions of the models and of this
  contract: a macro output holds between reads, and a fakeregfile read of the word
  written at the same clock edge returns the old word. A real memory that behaves
  otherwise needs a hold register or an old-word bypass inside the wrapper. Synthesis
  takes the macros' Liberty and LEF views and treats the models as black boxes.
* Proofs: with ``FORMAL`` defined, ``ri_ram_1r1w``'s macro branch keeps a behavioural
  array (``mem_r``, ``rdata_r``): proofs take the wrapper contract as given and
  simulation checks the tiling. Outside synthesis the macro branch also offers a word
  view under the same names, assembled from the macro models, for testbenches that look
  at stored words.

Sizes the wrapper chose for the shipped configurations on the RTL before the
accumulator's half-depth row macros and the macros forced (``FORCE_MACRO``) in the
descriptor queue and the decoder's tables (count x depth x width, macros per instance;
the macro counts of this tree's units: README, synthesis table):

=========================== ================================== ==========================
RAM                         Vision-inference                   Sensor-hub
=========================== ================================== ==========================
scratchpad sub-word (1P)    64 x 2048 x 73: 2 fakeram7_2048x39 4 x 1024 x 73: 2
                                                               fakeram7_2048x39 (half
                                                               the words used)
accumulator row (1R1W)      8 x 128 x 640: 10                  8 x 32 x 160: 3
                            fakeregfile_128x64                 fakeregfile_64x64
reorder buffer (1R1W)       1 x 256 x 264: 2 x 5               1 x 64 x 66: 2
                            fakeregfile_128x64                 fakeregfile_64x64
descriptor queue (1R1W)     1 x 16 x 531: 9                    flip-flops (2,124 bits)
                            fakeregfile_64x64
decoder cursor base (1R1W)  1 x 128 x 80: 2                    flip-flops (2,560 bits)
                            fakeregfile_128x64
decoder cursor work (1R1W)  1 x 128 x 56: 1                    flip-flops (1,792 bits)
                            fakeregfile_128x64
decoder first column (1R1W) flip-flops (2,048 bits)            flip-flops (512 bits)
=========================== ================================== ==========================

Totals: Vision-inference 128 fakeram7_2048x39, 93 fakeregfile_128x64 and 9
fakeregfile_64x64 (230 macros; 233 with the least-area choice: 12 fakeregfile_32x46 for
the descriptor queue); Sensor-hub 8 fakeram7_2048x39 and 26 fakeregfile_64x64 (34
macros; 84 with the least-area choice: 48 fakeram7_256x32 and 36 fakeregfile_32x46).
Liberty macro area of the changed RAMs: Sensor-hub scratchpad 26,831 um2 (16,511 with
48 fakeram7_256x32), accumulator 5,504 um2 (2,637), reorder buffer 459 um2 (330);
Vision-inference descriptor queue 2,064 um2 (989). The counts (of that
RTL) come from the elaboration of ``ri_npu_top`` (slang, every instance) with the
wrapper's choice printed per instance; the areas from the macros' Liberty ``area``.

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
so a zero input counts exactly ``WIDTH``. ``o_zero`` flags a zero input. ``ri_popcount``
checks its result against ``$countones`` in simulation; ``ri_lzc`` has no check of its own
(a combinational check is evaluated before the tree settles in coverage builds):
``ri_fp32_add``, its only user, checks the count against its input with clocked
assertions on the edge that registers the rounded sum.

Binary32 product rounding (ri_fp32_mul_rnd)
-------------------------------------------

The last step of ``fmul(a, b)`` (numerics chapter, Binary32 operations), one cell for
every binary32 multiplier of the block: ``ri_fp32_mul`` (its third part) and the
post-processor's lane multiplier ``ri_vpp_mul`` (its third part, for binary32 rows)
instantiate it, so both round the same way by construction. Inputs: the exact 48-bit
significand product of two normal operands (in ``[2^46, 2^48)``), the signed exponent sum
``ea + eb - 127`` (10 bits), the product's sign, and a special result (NaN, infinity or a
zero operand) with its flag, which the caller decides from the operands. The product is
normalized (one bit right when it is at least ``2^47``), rounded to 24 significant bits
with round to nearest even (guard bit, sticky OR of the rest; a carry out of the
significand raises the exponent with a zero fraction), then the exponent range applies:
255 or more gives infinity of the product's sign, 0 or less zero of its sign (a result
below ``2^-126`` after rounding is flushed). A flagged special result passes unchanged.
The cell is combinational; the caller registers its output. It is checked through its
users: the floating-point unit bench (``dv/unit/fp``, ``fp_fmul``: ``ri_fp32_mul``
against the C reference on random, special and tie operands) and the lane-multiplier
bench (``dv/unit/vpp``, ``vpp_mul``, ``vpp_mul2``: ``ri_vpp_mul`` against
``ri_fp32_mul`` and the exact integer product).

Verification
------------

The common cells have unit tests of their own (see the test plan), written from this
chapter, and are exercised by every unit that uses them.
