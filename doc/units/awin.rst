Activation window
=================

The activation window (``rtl/awin``, top ``ri_awin_top``) holds the activations of one
K-slice for one pixel group in two buffers, fills the free buffer from the scratchpad
with an im2col address generator, and feeds every weight slot of the MAC array the
window column its weight needs. It implements the window barrier and the pipeline timing
of the compute dataflow chapter.

==================== ============================================================
module               function
==================== ============================================================
``ri_awin_top``      fill command queue, buffer barrier (full / busy flags), errors
``ri_awin_setup``    layer constants, per-fill position setup (shift-and-add)
``ri_awin_walk``     run generator, word splitter, request queue, read requests
``ri_awin_wpipe``    read-latency delay line, byte rotate, pad / zero merge
``ri_awin_buf``      the two buffers (flip-flops) and the select stage
``ri_awin_pkg``      local types: layer constants, fill context
==================== ============================================================

Common cells used: ``ri_fifo`` (fill command queue; it and the request queue store with
each entry a data-field and a control-field parity bit added by the unit), ``ri_fifo_inj`` (when to
flip those parity bits for INJ_FIFO) and ``ri_clk_gate`` (one per buffer).

Buffers
-------

Each buffer holds ``WIN_CH`` bytes by ``NUM_LANES`` pixels, plus one poison bit per
byte (Vision-inference 64 x 16, Sensor-hub 16 x 4). INT8: buffer ``b`` byte ``(j, p)`` is
K element ``j`` of the K-slice for pixel ``p`` of the group. BF16: a K-slice is
``WIN_CH/2`` elements (32 Vision-inference, 8 Sensor-hub; ``WIN_CH/8`` tile columns),
element ``j`` in bytes ``2j`` (low byte) and ``2j+1`` (high byte). FP8 operands
(``layer.fp8``, data formats chapter, FP8 layers) have ``dtype`` INT8, so the fill is the
INT8 fill: one FP8 byte per K element, ``WIN_CH`` elements per K-slice (the unit reads
``dtype`` only, never the FP8 fields of the layer). Window positions below are bytes in
every case. The buffers are flip-flops: the select stage reads
``NUM_SLOTS`` arbitrary columns of a buffer every cycle, which no SRAM macro provides.

Clock gating: each buffer's register bank is clocked through its own ``ri_clk_gate``,
enabled only in the cycles the write bus addresses that buffer (one pixel column per
cycle during its fill), with ``i_test_en`` forcing the clock on for scan. Outside its
fill a buffer's clock is off: while the select stage reads it, while the other buffer
fills and while the unit is idle. The gate's enable comes from the write bus register,
so it is stable before the gate's latch closes. The pixel-column and byte enables stay
on the banks' flip-flops (operand gating), and the select registers still load only for
groups with valid slots.

Fill command
------------

A fill command (``win_fill_t``) fills buffer ``buf_id`` with:

* pixels ``p = 0 .. npix-1`` in raster order from output pixel ``(oy0, ox0)``, wrapping
  at ``layer.out_w`` to the next output row;
* K positions ``j = 0 .. WIN_CH-1`` from tap ``(ky0, kx0)``, channel ``ci0``: the channel
  steps by one and wraps at ``layer.cp`` to channel 0 of the next tap (``kx`` first,
  then ``ky``). Positions past the last tap are not written (don't-care).

Element ``(p, j)`` at output pixel ``(oy, ox)``, tap ``(ky, kx)``, channel ``ci`` is input
``(iy, ix, ci)`` with ``iy = oy*stride + ky*dil - pad_top`` and
``ix = ox*stride + kx*dil - pad_left``, read at
``in_base + iy*in_row_pitch + ix*in_pix_pitch + e*ci`` (``e`` = 1 INT8, 2 BF16, the
element little-endian), with ``in_base`` the fill command's own ``win_fill_t.in_base``:
the descriptor's ``in_base`` for a resident command, the band's input base when
streaming (compute dataflow chapter, Band streaming). ``layer.in_base`` is not used;
padding is decided on the layer's coordinates ``(iy, ix)`` whatever the base. An out-of-bounds ``(iy, ix)`` gives the pad value: INT8
``pad_value[7:0]`` (also the FP8 pad byte of an FP8 layer), BF16 the 16-bit
``pad_value`` (low byte at ``2j``, high byte at ``2j+1``); a channel ``ci >= in_c`` (the padding channels up to ``cp``) gives 0.
The generator works in bytes: for BF16 the channel counts ``cp`` and ``in_c`` and the
first channel ``ci0`` are doubled (taken as ``2*cp``, ``2*in_c``, ``2*ci0`` bytes) when
the setup and the run generator read them, and every step of the walk is unchanged
(kernels 1 to 7, stride 1 and 2, dilation, padding, depthwise); the descriptor check's
``in_pix_pitch >= 2*Cp`` keeps the doubled counts within the 17-bit signed run length.
Both constants carry no poison, also for the zero channels that share a scratchpad word
with real ones. A byte read from a poisoned 64-bit sub-word is poisoned. Pixels
``p >= npix`` are not written (don't-care). Depthwise convolution needs no mode of its
own: the K ordering of its block-diagonal weights is the same, and a K-slice inside one
tap is a contiguous channel range.

Fill path
---------

::

  i_fill -> fill queue (2, parity) -> position setup -> run generator -> word splitter
         -> operation register -> request queue (2, parity) -> scratchpad window port
         -> delay line (SPM_RD_LAT) -> rotate / merge -> write bus register -> buffer

Layer constants. ``ri_awin_setup`` registers, in two stages, the steps the walk adds:
``stride*in_pix_pitch``, ``stride*in_row_pitch``, ``dil*in_pix_pitch``,
``dil*in_row_pitch``, and the padding offset
``pad_top*in_row_pitch + pad_left*in_pix_pitch``. The factors are 1- to 4-bit layer
fields, so each product is a sum of at most four shifted pitches. A change of the
fields these depend on (pitches, stride, dilation, padding) holds off the next fill
setup for three cycles (the layer is stable while a command runs; an assertion checks
that it does not change while the unit is busy).

Position setup. The fill's origin, the address of output pixel (0, 0) at tap (0, 0), is
``in_base - padding offset`` with the fill command's ``in_base``: one subtraction,
registered in the multiply cycles (there is at least one), so it adds no cycle. The
first pixel's addresses need ``oy0*stride*in_row_pitch`` and
``ox0*stride*in_pix_pitch``, and the first tap's offset ``ky0*dil*in_row_pitch +
kx0*dil*in_pix_pitch``. The setup computes them by shift-and-add, one multiplier bit per
cycle for all four products in parallel, stopping after the highest set bit: one pop
cycle, ``max(1, bits)`` multiply cycles (``bits`` up to 16 for ``oy0`` or ``ox0``), two
summing cycles (the row address ``origin + oy0*stride*in_row_pitch``, then the pixel
address). When a fill has the same ``(in_base, oy0, ox0)`` as the previous one (every
K-slice after the first of a pixel group within one band) the row and pixel addresses
are reused and at most three multiply cycles remain (6 cycles in all); a fill with
another base at the same position (a new band) computes them again. Setup runs while the previous fill
is walked, so it costs nothing between fills that issue for 6 cycles or more (20 or more
for the first K-slice of a group with 16-bit coordinates).

Run generator. Walks the context pixel by pixel and, per pixel, tap by tap; every cycle
it emits one run: the K positions ``[j, j_end)`` of one (pixel, tap), ending at the end of
the tap's ``cp`` channels or at the end of the window, with ``[j, j_real)`` the part read
from memory (in bounds, ``ci < in_c``). A pixel ends at the end of the window or after
the last tap. Every step is incremental: the next tap adds ``dil*in_pix_pitch`` (or, at
the end of a kernel row, ``dil*in_row_pitch`` to the row offset) and ``dil`` to the tap
coordinate; the next pixel adds ``stride*in_pix_pitch`` and ``stride`` (or, at the row
wrap, ``stride*in_row_pitch`` to the row address). The bounds check is one add and two
compares per coordinate. There is no multiply, divide or modulo in the per-cycle path.

Word splitter. Holds one run and cuts its memory part into scratchpad words: the first
word from the run's byte offset to the word end, then whole words, the last up to
``j_real``; the last operation also covers the zero or pad positions ``[j_real, j_end)``.
A run with no memory part (out-of-bounds tap, or only zero channels) is one operation
without a read. Each operation carries its write range, memory range, the byte rotation
``(offset - j) mod WBY``, the pixel, the buffer and whether it is the fill's last.

Request queue. Two entries with a registered ready (high while the second entry is
free) separate the walk from the scratchpad's ``i_spm_ready``. The head entry sits in a
fixed register: ``o_spm_valid`` is its valid flip-flop ANDed with its read bit, and
``o_spm_addr`` is its word-address flip-flops, so the request comes straight from
registers. The head moves into the delay line in the cycle it is accepted (an operation
without a read moves on at once); the accept only selects what the head register loads
next (the second entry, else the operation arriving now: a 2:1 select and the register
enables), so the arbiter's grant drives no more than that. One operation enters and one
leaves per cycle at full rate, as with a 2-entry first-word fall-through FIFO.

Response alignment. The delay line is ``SPM_RD_LAT`` deep with no stall: an operation
reaches its end in the cycle of its read response (the window port has a fixed latency
and no response backpressure). There the word is rotated so that word byte
``(j + rot) mod WBY`` lands on position ``j``; per-sub-word poison becomes per-byte
poison the same way; positions outside the memory range take the pad value or zero. The
result is registered as the write bus (one pixel column, a byte-enable per K position)
and written into the buffer in the next cycle. After a flush the line is empty and
responses to reads accepted before the flush are dropped.

Fill cycle counts
-----------------

Counts for a fill of ``NUM_LANES`` pixels, the same for INT8 and BF16 (a BF16 fill of
``WIN_CH/2`` channels is ``WIN_CH`` bytes per pixel). One operation issues per cycle; a (pixel,
tap) run of ``n`` memory bytes starting at byte offset ``o`` of a word takes ``ceil((o +
n) / WBY)`` operations (one if it has no memory part). Runs, pixels and fills follow
each other with no idle cycle.

=============================================== ===================== ===============
fill                                            Vision-inference      Sensor-hub
=============================================== ===================== ===============
``WIN_CH`` channels of one tap, word-aligned    32 (2 words / pixel)  8 (2 / pixel)
the same, not word-aligned                      48 (3 words / pixel)  12 (3 / pixel)
one pixel entirely out of bounds (padding)      1 per run             1 per run
=============================================== ===================== ===============

These are issue cycles, i.e. the interval between back-to-back fills when the other
buffer is free and the scratchpad grants every cycle (measured: 32 and 48 cycles on
Vision-inference, see Verification). The latency from the cycle a fill starts (its
context is taken) to ``o_win_full`` is ``N + 8`` cycles for ``N`` operations:

===== ===================================================================
cycle event (fill start in cycle 0, scratchpad grants at once)
===== ===================================================================
0     context taken, generator loaded
1     first run emitted into the word splitter
2     first operation registered
3     operation in the request queue
4     first read requested and accepted
7     response (``SPM_RD_LAT`` = 3), rotated and merged
8     write bus valid, buffer written
N+8   ``o_win_full[b]`` set, ``N`` operations after the first
===== ===================================================================

Buffer barrier
--------------

* ``busy[b]`` is set when a fill of ``b`` starts and cleared when its last write is done;
  ``full[b]`` (``o_win_full``) is set at the same time. A fill starts only when its
  buffer is neither full nor busy.
* A group with ``job_last`` for buffer ``b`` clears ``full[b]`` as it passes the select
  stage (``o_win_full[b]`` is low from the next cycle). A fill for ``b`` can start in
  the cycle after.
* A ``job_last`` group for a buffer that is not full (a marker group issued before its
  fill completed) is counted per buffer and frees the buffer as soon as that fill
  completes, so the buffer never stays full without a consumer.
* ``i_flush`` empties both queues, abandons the fill in progress, clears the flags of both
  buffers and the setup's reuse information.

Fill commands queue in a 2-entry FIFO (``o_fill_ready``); with the setup stage holding a
third context, the next fill is ready to start in the cycle its buffer frees.

Select stage
------------

INT8 (``i_sel_grp.dtype`` = INT8): for every slot ``s``,
``o_act[s][p] = buffer[i_sel_grp.buf_id][i_sel_kcol[s]][p]`` for all lanes ``p``, with
``o_act_poison`` likewise, registered: ``AWIN_SEL_LAT = 1``.

BF16 (``i_sel_grp.dtype`` = BF16, compute dataflow chapter, Cell mapping): BF16 slot
``j`` (0..7 Vision-inference, 0 Sensor-hub) has its window column ``c`` (in BF16
elements) on ``i_sel_kcol[4j]``; ``o_act[4j][p]`` is byte ``2c`` (the element's low
byte), ``o_act[4j+1][p]`` byte ``2c+1`` (high byte), ``o_act_poison[4j][p]`` the OR of
both bytes' poison, and ``o_act[4j+2]``, ``o_act[4j+3]``, ``o_act_poison[4j+1..4j+3]``
are zero; ``i_sel_kcol[4j+1..4j+3]`` are not used. Index ``4j+1``'s column is taken from
``i_sel_kcol[4j]`` by a 2:1 select in front of its mux, so the stage keeps one mux per
slot index. The stage
holds only this mux (2 x ``WIN_CH`` : 1 of ``NUM_LANES`` x 9 bits per slot).

FP8 (``i_sel_grp.fp8``, with ``dtype`` INT8; compute dataflow chapter, Slot grouping
(FP8), Cell mapping): the INT8 select on the even indices, so FP8 slot ``j`` has its
activation byte (column ``i_sel_kcol[2j]``) on ``o_act[2j][p]`` and its poison on
``o_act_poison[2j][p]``; ``o_act`` and ``o_act_poison`` of the odd indices are zero (their
registers load zero in an FP8 group). The output
registers load only for groups with valid slots (not for marker groups);
``o_act_valid`` is ``i_sel_valid`` registered. Writes go only to a buffer that is not
full and selects only read a full buffer, so a select never sees a partly written
buffer.

============= ============================================================
cycle         select stage
============= ============================================================
``t0``        ``i_sel_valid``, ``i_sel_grp``, ``i_sel_kcol`` from the scheduler
``t0 + 1``    ``o_act_valid``, ``o_act``, ``o_act_poison`` to the MAC array;
              ``o_win_full[b]`` low if the group had ``job_last``
============= ============================================================

Errors and status
-----------------

Both queues store an even-parity bit over a data field and one over a control field of
every entry, with the error-injection IDs of the INJ_FIFO target:

=== ===================== ======================================= ==========================
ID  FIFO                  data field (what is written)            control field (where,
                                                                  when)
=== ===================== ======================================= ==========================
11  fill command queue    ``in_base``, ``oy0``, ``ox0``,          ``buf_id``, ``npix``
                          ``ky0``, ``kx0``, ``ci0``
12  read request queue    word address, memory range end,         read issued, buffer, pixel,
                          rotation, pad-or-zero, fill poison      write range, last of fill
=== ===================== ======================================= ==========================

The fill's ``in_base`` belongs to the data field of ID 11: like the pixel and K fields it
decides which addresses are read, not where in the buffer or how many writes happen, so
a corrupted base leaves the walk bounded and the fill is written poisoned.

Both are checked when the entry is popped. A data-field error is reported as
``ERR_FIFO_DATA`` (a data error) and poisons what the entry writes: every byte of the
fill (ID 11, carried as a poison flag through the setup, the walk and the request queue)
or every position of the operation (ID 12); the command continues unless the policy
aborts it. A control-field error is reported as ``ERR_FIFO_CTRL`` (a command error): its
fields cannot be trusted, so the command processor aborts the command; the walk stays
bounded whatever the corrupted fields hold (at most ``NUM_LANES`` pixels, at most
``kh*kw`` runs per pixel). Reports on ``o_err``: one cycle, source ``SRC_AWIN``,
``addr`` and ``info`` 0; both classes in one cycle report FIFO_CTRL only.

Injection (``i_csr``, through the common cell ``ri_fifo_inj`` with IDs 11 and 12, each
push driving both of its queue's write strobes): while ``inj_arm`` is set,
``inj_target`` is INJ_FIFO and ``inj_mask[4:0]`` is 11 or 12, the next push into that
queue has the parity bit of its data field (``inj_mask[5] = 0``) or control field
(``inj_mask[5] = 1``) flipped. A single shot (``inj_every = 0``) is applied once, pulses
``o_inj_done`` in the next cycle and is not applied again until ``inj_arm`` has been
low; with ``inj_every`` every push is flipped and ``o_inj_done`` stays low. A push in a
flush cycle is not counted (the flush drops it). Poison is not an error here: it travels
with the data. ``o_idle`` is high when no fill is queued, set up, walked or in flight.

Assertions
----------

In ``ri_awin_top`` and its sub-modules (checked under Verilator with ``--assert``):

* read responses arrive exactly ``SPM_RD_LAT`` cycles after each accepted request, and
  every operation with a read meets its response at the end of the delay line;
* a read request holds its address until accepted;
* a fill starts only into a free buffer; a buffer is written only while busy and not
  full; full and busy exclude each other; the early-release count does not overflow;
* ``i_sel_valid & !i_sel_grp.marker`` implies ``o_win_full[i_sel_grp.buf_id]``;
* fill commands have ``1 <= npix <= NUM_LANES`` and stay stable while not accepted;
* write ranges are ordered and inside the window, and a read covers one word;
* the layer does not change while the unit is busy;
* the setup's context is stable until taken and its multiply loop is bounded;
* the clock gate's enable is known and its test enable opens it (in ``ri_clk_gate``).

Verification
------------

Per-fill input base (this version): a third private bench (not part of the
repository) drives ``ri_awin_top`` alone in both configurations with 30 random layers
per seed (kernels 1..7 each way, stride 1 and 2, dilation 1 to 3, padding up to
``k-1``, ``in_c`` 1..40, pixel pitches above ``e*cp``, one layer in four BF16), up to
three pixel groups of up to four K-slices each, and a random 20-bit ``in_base`` for
three fills in four (the previous fill's base otherwise), so that consecutive fills at
the same pixel position also change base; ``layer.in_base`` is random and unrelated.
It compares every scratchpad word address requested, in order, with the sequence
computed from the run and word-splitter definitions above, and every written byte,
read through the select stage, with the element definition. Seeds 1 to 5 pass:
Sensor-hub 283 to 316 fills and 1,874 to 2,685 reads per seed, Vision-inference 135 to
193 fills and 9,060 to 15,021 reads, all matching. At Sensor-hub, seed 1, a planted
fault keying the address reuse on ``(oy0, ox0)`` only fails 2,106 address checks, and
the previous RTL (origin from ``layer.in_base``) 2,609. The same bench checks INJ_FIFO
on IDs 11 and 12 (single-shot data, single-shot control and every-write data on each):
reports, ``o_inj_done`` and the poisoned fill or operations are as the errors section
above says, in both configurations (seed 7). Fill interval with this RTL (1 x 1 layer,
``WIN_CH`` channels, ``NUM_LANES`` pixels per fill, every fill a new pixel group with a
new base, scratchpad always ready, 24 fills): Vision-inference 32 cycles word-aligned and
48 unaligned, as before; Sensor-hub 8 to 10 aligned and 12 unaligned, the 10 where the
setup of a group with ``ox0`` of six bits outlasts an 8-cycle fill (known limitation
below), the same 8 to 10 as the previous RTL on that bench.

The unit is verified at the top level by the system testbench. The version that added
BF16, the parity fields and the clock gates passed ``conv3x3_s2_v``, ``sparse_rand50_v``,
``perf_conv1x1_v``, ``dw3x3_s`` and ``conv7x7_s`` (INT8; a copy of the tree with the
``ri_npu_top`` wiring of the new ports); the other top-level tests were not run on it.
During design a private smoke test (not part of the repository) compared the buffer
contents, read through the select stage, against a behavioural model of the element
definition above, for both configurations: 1 x 1 aligned and unaligned, 3 x 3 with stride 2
and ``in_c = 3``, dilation 2 and 3, 5 x 5 and 7 x 7 kernels with ``out_w < NUM_LANES``,
channel counts not a multiple of four, pixel pitches larger than ``cp``, random scratchpad
backpressure, random poison, flush in the middle of a fill, an early ``job_last`` marker and
a forced parity error. It measured the 32- and 48-cycle fill intervals given above.

For BF16, the parity fields and the clock gates a second private bench (not part of the
repository) drives ``ri_awin_top`` alone in both configurations: 40 random layers per
seed, three of four BF16 (kernels 1..7 each way, stride 1 and 2, dilation 1 to 3,
padding up to ``k-1``, ``in_c`` 1..40 or 1..3, pixel pitches above ``e*cp``, random
``in_base``, 16-bit pad values), up to three pixel groups of up to four K-slices each,
random scratchpad ready and random poison (one sub-word in 20); after each fill it reads
every window column through the select stage with the BF16 slot mapping (or INT8) and
compares every lane of every slot index, the zero indices included, with a model of the
element definition above. It injects a data and a control parity error into each of
FIFO IDs 11 and 12 and checks the reports, the poisoned fill or operation and
``o_inj_done``. Seeds 3 to 7 pass in both configurations (about 45,000 compared bytes
per seed at Sensor-hub, 320,000 to 520,000 at Vision-inference); a planted fault (the
BF16 pad value's high byte replaced by its low byte) fails 3,880 of 44,480 checks.

FP8: an FP8 layer's fill and its select on the even indices are those of INT8; the
select stage zeroes the odd indices of an FP8 group. FP8 layers run through the unit in
the FP8 top-level tests of ``make test`` (``dv/tests/fp8``, both configurations); the unit
has no bench of its own. With the zeroing in place (a select-stage change only) these
top-level tests passed on Sensor-hub (``make test``): ``matmul_s``, ``conv3x3_s2_s``,
``conv_pad_s``, ``conv_rand_s``, ``dw3x3_s``, ``sparse_mix_s``, ``overlap_rand_s``,
``bf16_conv3x3_s2_s``, ``bf16_rand50_s``, ``bf16_rows_s``, the seven ``wpois_*_s`` and the
27 ``int4_*_s`` tests (44 tests); the Vision-inference top level was not run on it.

Integration
-----------

Ports added to ``ri_awin_top``: ``i_test_en`` (input, the block's clock-gate test enable,
``ri_npu_top``'s ``i_test_en``), ``i_csr`` (``csr_t``, input, the register file's ``csr``:
``inj_target``, ``inj_every``, ``inj_arm``, ``inj_mask[4:0]``) and ``o_inj_done`` (output,
one-cycle pulse, to the register file with the other units' ``o_inj_done``). No unit input
reaches a unit output combinationally (Yosys input cones of the output ports after
``synth -flatten`` and ``splitnets``, Sensor-hub).

Synthesis
---------

Cells, area and setup slack of both configurations: (README, synthesis table).

Before the FP8 path, Sensor-hub (``make synth``, awin:1): 3,019 flip-flops, worst path
from ``i_layer.cp`` into the walker's ``g_iy_r`` (19 logic levels), 2 clock-gate cells
with +1,694.9 ps at their enables, no input-to-output path. ``ri_clk_gate`` maps to the
ASAP7 integrated clock-gating cell ``ICGx1_ASAP7_75t_R`` under the ASAP7 synthesis
settings (``syn/config.mk``), whose enable pins the timing run checks.

A logic-only estimate of the INT8-only RTL (before the BF16 select, the queue parity and
the clock gates; Yosys with the slang front end and ABC mapping to the ASAP7 RVT
slow-corner libraries, OpenSTA at a 2.5 ns clock, ideal clock, no wire load, no
placement, zero port delays; not the project's flow) gave 658,980 cells, worst
register-to-register path 1.36 ns (buffer storage fanout into the select). The select
stage was about nine tenths of the cells: 32 slots x 144 bits of 128 : 1 multiplexing,
which the architecture's per-slot window select implies.

Known limitations
-----------------

* Scratchpad byte addresses wrap modulo ``2^SPM_AW`` and word addresses are taken modulo
  the scratchpad size; the descriptor checks must keep the input tensor inside it.
* The first fill of each pixel group needs up to 20 setup cycles; on Sensor-hub, where
  a fill issues in 8 to 12 cycles, this can delay that fill.
* The select stage is a 128 : 1 mux of 144 bits for each of 32 slots on
  Vision-inference (about 590,000 cells in the logic-only estimate, Synthesis); its
  placement and routing have not been tried.
