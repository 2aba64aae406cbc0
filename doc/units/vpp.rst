Vector post-processor
=====================

``ri_vpp_top`` turns the accumulators of a full bank into outputs in the scratchpad:
bias, requantization or conversion to BF16 or FP8, residual add and activation, exactly as
the numerics chapter (Output path, FP8 output, PWL table) defines them. Sub-blocks, one file each in
``rtl/vpp``:

=============== ==========================================================================
module          function
=============== ==========================================================================
ri_vpp_ctrl     job sequencing, drain requests, two-entry buffer, row issue, write credits
ri_vpp_param    parameter record prefetch and PWL table load through the read port
ri_vpp_tbl      PWL table registers and breakpoint comparison keys
ri_vpp_res      residual reader: per-pixel two-word buffers, element extraction
ri_vpp_rdarb    read-port arbiter of the parameter and residual (or pooling) readers
ri_vpp_pool     pooling reader: issue sequence and reads of a pool job
ri_vpp_pool_acc pooling accumulators: extraction, INT32 and binary32 sums and maxima,
                entry hand-over
ri_vpp_pool_org window origins and base addresses of a pool job's pixels
ri_vpp_addr     output address of each pixel of the job
ri_vpp_pipe     row pipeline: control fields and parameters beside ``NUM_LANES`` lanes
ri_vpp_lane     one lane: integer requantization, residual, INT8 sum, ``f2bf`` or
                ``f2f8``, PWL, activation
ri_vpp_mul      the lane multiplier, shared by ``t = a * mult`` (INT8 rows) and
                ``fmul(f, scale)`` (binary32 rows)
ri_vpp_lane_fp  binary32 front of a lane: bias ``fadd`` or ``i2f``, ``f2i``, BF16 or
                FP8 residual ``fadd``
ri_vpp_xpose    transpose buffer and the write port
ri_vpp_top      the sub-blocks, parity error injection (FIFO IDs 16 to 20, common cell
                ``ri_fifo_inj``) and the error report
=============== ==========================================================================

The binary32 cells are common cells (``rtl/common``, in ``rtl/common/common.f``):
``ri_fp_cvt_i2f``, ``ri_fp_cvt_f2i``, ``ri_fp_cvt_f2bf``; the lanes also use
``ri_fp32_add``, ``ri_bf16_mul`` and, for FP8 outputs, ``ri_fp8_dec`` (``f8bf``,
combinational) and ``ri_fp_cvt_f2f8`` (``f2f8``, 0 or 1 stage). A lane's ``fmul`` is not
the common cell ``ri_fp32_mul`` but ``ri_vpp_mul`` (below), with the same results: both
end in the one common rounding cell ``ri_fp32_mul_rnd`` (common cells chapter). Each cell
of the table below has the ports ``i_clk``, ``i_en`` (advance every register of the
cell), operands, result, and a parameter ``STAGES`` (latency in enabled cycles):

============== ======= ====================================================================
cell           STAGES  parts (a register after each part from the last one backwards)
============== ======= ====================================================================
ri_fp32_mul    1..3    unpack and two 24 x 12 partial products; 48-bit product sum and
                       exponent; normalization, RNE rounding, flush and overflow
ri_fp_cvt_i2f  1..2    sign, magnitude and leading-zero count; shift, RNE rounding
ri_fp_cvt_f2i  1..2    shift into 31 integer bits with guard and sticky; half-to-even
                       increment, sign, saturation
ri_fp_cvt_f2bf 0..1    RNE on the low 16 bits, NaN to ``0x7FC0`` (0 is combinational)
============== ======= ====================================================================

Job flow
--------

A job (``vpp_job_t``) is accepted when the unit is idle. Acceptance starts, in parallel,
the parameter prefetch of channels ``ch0 .. min(ch0 + 4*nent, out_c) - 1`` (preceded by
the PWL table, see below) and the pixel address computation; when the addresses are
ready the residual reader starts (residual layers). When the registered
``i_bank_full[bank]`` is set the controller drains entries ``0 .. nent-1`` into a
two-entry buffer: a request is made only while the requests in flight plus the entries
held are fewer than two, so a response (``ACC_DRAIN_LAT`` cycles later, no
back-pressure) always has a free slot. Rows are issued from the buffer one per cycle:
row ``r`` of entry ``e`` is channel ``m = ch0 + 4e + r``; a row with ``m >= out_c`` is a
bubble. A row waits for its parameter record, for the residual element of every pixel
(residual layers) and for the write credits of the pixels whose output word it
completes. After the last row of the last entry is issued the bank is released
(``o_bank_release`` one cycle later, with the job's bank). ``o_job_done`` pulses once
the lane pipeline and the transpose buffer are empty, that is after the job's last write
was accepted and its poison count given out; the next job is accepted after that.

``i_bank_full`` is registered before use, so ``o_drain_valid`` depends on registers only.
The delayed level cannot be stale: a bank's next job is accepted only after the previous
job's last write, many cycles after its release.

Pool jobs (``vpp_job_t.pool`` set) take their entries from the pooling reader instead of
a bank (Pooling reader below).

Throughput
----------

One row of ``NUM_LANES`` outputs per cycle while the read and write ports keep up. The
read port is shared: records cost one word per two rows on Vision-inference; an INT8
residual costs one word per pixel per 32 rows (plus one per pixel for a misaligned
start), a BF16 residual one word per pixel per 16 rows; FP8 outputs and residuals cost
what INT8 ones do (one byte per element). BF16 outputs fill a word every 16 rows per
pixel, so they need one write word per row on Vision-inference.

With the record cache (Vision-inference) only a pass's first job reads records; the
later jobs of the pass read the residual only, one word per row for a BF16 residual, so
the unit keeps one row per cycle with a BF16 output and a BF16 residual while the read
port accepts a word per cycle (the pass's first job: 1.5 words per row).

Measured before the record cache, in a private unit check with the scratchpad always
ready, from job acceptance to the bank release, a full pass of 128 entries (512 rows, 16
pixels; the figures include the parameter latency, address set-up and drain latency;
the first job of a PWL command also loads the table):

=========================================== ================ =====================
case (Vision-inference)                     cycles           port limit
=========================================== ================ =====================
INT8 output, no residual                    542 - 552        one row per cycle
INT8 output, INT8 residual                  547 - 548        about 1.03 port cycles
                                                             per row
BF16 output, BF16 residual                  641 - 1017       1.5 read words per row:
                                                             about 2/3 row per cycle
=========================================== ================ =====================

Sensor-hub (32 entries, 128 rows): 338 - 405 cycles without and 358 - 380 with an INT8
residual; its 64-bit read port needs two words per record, so it issues at most one row
every two cycles. Between jobs the unit adds the pipeline depth (17) and the last writes
(about 20 + ``NUM_LANES`` cycles). That unit check was not rerun with the record cache.

Parameter prefetch
------------------

Records are 16 bytes at ``param_base + 16*m`` (16-byte aligned). The job's record fields
(first record address ``param_base + 16*ch0``, record count, first-job and table flags,
table address) are registered in the cycle the job is accepted, and the prefetcher starts
from those registers one cycle later: the word-count arithmetic, the record cache's key
compare and the read counters see no unit input in the same cycle (the job handshake and
the layer both arrive with the port input delay). This adds one cycle between the job's
acceptance and its first record read, and none between jobs: a job is accepted only when
the unit is idle, and the register is loaded in the acceptance cycle itself. The
prefetcher reads the
words spanned by the job's records in address order as fast as the read port accepts,
limited by a credit: record reads in flight plus words held never exceed the four-word
response FIFO, because responses cannot be back-pressured. Vision-inference (256-bit
words) takes two records per word, starting at the slot given by address bit 4;
Sensor-hub (64-bit words) assembles a record from two words. A record is poisoned when
either of its sub-words was returned poisoned or fails its parity check; the poison is
ORed into every output of that channel.

Every read the port accepted for the prefetcher is tracked for ``SPM_RD_LAT`` cycles;
the response in that cycle is its own. A flush marks the tracked reads for discard;
``o_idle`` stays low until they have responded.

Record cache (``WORD_BITS`` >= 128, Vision-inference). The pixel groups of a pass use
the same records (the command processor's loop nest runs the groups of a pass one after
the other), so the prefetcher keeps the words of one pass's records in a RAM
(``ri_ram_1p``, ``4*E/2`` = 256 words of 256 data bits with their four poison and four
parity bits; by the wrapper's least-area rule eight ``fakeram7_256x34`` macros side by
side). The cache is named by the first record
word and the word count of the job that filled it. A job with the same first word and
count takes its record words from the cache, one per cycle, under the same credit as
scratchpad reads (FIFO room), and issues no record read; any other job reads its records
from the scratchpad and writes each arriving word into the cache (when the pass fits, at
most 256 words). The first job of every command (the job at the origin, which also loads
the PWL table) never uses the cache, so records written by software between commands are
always read again; within a command the parameter region is not written (resident
operands). The cache words keep the parity computed on arrival, with the poison bits:
a word corrupted in the RAM fails its parity check when its record is presented, exactly
like a word of the response FIFO (ID 16: the record is poisoned and the error reported);
an ID 16 injection inverts the parity of the next word stored in the FIFO, from either
source, and never of the cache copy. A flush empties the cache. Sensor-hub has no cache
(a record is two 64-bit words; its rate is one row per two cycles in any case).

PWL table
---------

The table (64 entries of 8 bytes, ``ri_pkg::pwl_ent_t``) sits at
``param_base + 16*out_c``. It is read once per command, by the parameter reader, before
the records of the command's first job: the first job of every command is the one at the
origin (``oy0 = ox0 = ch0 = 0``, the loop nest's first pass and first pixel group), and a
job at the origin of a PWL layer loads the table (512 bytes, 16 or 17 Vision-inference
words, 64 Sensor-hub words; table reads need no FIFO room and are issued first). Table
words are written into ``ri_vpp_tbl`` as they arrive; because responses are in order,
the table is complete before the job's first record is presented, so no row waits on it
mid-layer. There is a single table buffer, no double buffering: a new command's first
job is accepted only after the previous command's last job has left the pipeline, so the
table is never rewritten under rows that use it. The cost is the table read once per
command (16 to 17 cycles on Vision-inference, 64 on Sensor-hub, before the first row).

Each breakpoint is stored with a comparison key (17 bits, signed), so that the segment
``i = #{ j in 1..63 : bp_j <= y }`` is a popcount of 63 signed compares of keys against
the lane value's key: INT8 output, the INT16 breakpoint saturated to -129..128 against
``y`` sign-extended; BF16 output, the value as its magnitude with its sign (``-0 = +0``, a
subnormal reads as zero), a NaN breakpoint above every value. The 63 compares and eight
popcounts of eight are one stage, the sum of the eight counts the next, the 64:1 selection
of slope and offset the next.

Residual reader
---------------

The residual tensor has the output layout (output pitches, element size of the output
format) at ``res_base``, an absolute scratchpad address (resident also when the output
streams); the residual element of pixel ``p`` and channel ``m`` is at the output
address plus ``res_base - out_base`` with the job's ``out_base``. The difference is
registered when the job is accepted (one subtraction); the residual reader starts only
after the pixel addresses are done, and both stay unchanged until the next job is
accepted, so each pixel's residual address is one add of two registers. For one job a pixel's elements of channels
``ch0 ..`` are one contiguous byte run, while rows consume them channel by channel for all
pixels at once. Each pixel therefore has a two-word buffer: the current word (its element
taken at the pixel's byte lane, as the transpose buffer places output bytes) and the
next word, prefetched. A request register is loaded, in round-robin order, from the
pixels with words left and a free buffer slot (a read in flight counts as taken) and
offered on the read port until accepted; the response (tracked for ``SPM_RD_LAT`` cycles)
goes to its pixel's buffer. A row is issued only when every valid pixel holds its current
word; the word is dropped at its last element or at the job's last row. With all pixels
consuming one word per ``WORD_BITS/8`` (INT8) rows, the two-word buffer gives each pixel
that many cycles to fetch its next word, so the reads are hidden when the port keeps up.
The buffers (``NUM_LANES`` x 2 words) are on a clock gated to the arrival cycles.

BF16 elements (BF16 output) must be two-byte aligned: the job's ``out_base``,
``res_base`` and both output pitches even (asserted; the command processor's descriptor
check does not test it yet).

Read-port arbiter
-----------------

``ri_vpp_rdarb`` shares the VPP_RD port between the parameter reader (records and the
table) and the residual reader (or, on a pool command, the pooling reader). The port
request is a register (valid, word address, requester, tag): it takes a requester's read
when it is empty or its read is accepted in that cycle, and holds it until accepted, so
``o_rd_valid`` and ``o_rd_addr`` come straight from flip-flops. When both requesters
offer a read the grant alternates. A requester's ready is the register's load enable
with its grant: ``i_rd_ready`` only enables register updates (the port register, the
requesters' counters and request registers). Each read carries its requester's tag (the
parameter reader's read kind, the residual reader's pixel, the pooling reader's slot
fields); the arbiter marks the cycle the port accepts a read (``o_prm_acc``,
``o_res_acc``, ``o_acc_tag``) and each requester tracks its response from that cycle
(``SPM_RD_LAT`` cycles later, in order). The register adds one cycle between a
requester's read and the port; the rate stays one read per cycle. A flush withdraws a
read not yet accepted.

Pixel addresses
---------------

Pixel ``p`` of the job is the ``p``-th pixel in raster order from ``(oy0, ox0)``, wrapping
at ``out_w``. ``out_base`` is the job's own ``vpp_job_t.out_base`` (the descriptor's
``out_base`` for a resident command, the band's output base when streaming: compute
dataflow chapter, Band streaming), registered with ``oy0``, ``ox0`` and ``ch0`` when the
job is accepted; ``layer.out_base`` is not used. ``ri_vpp_addr`` registers
``oy0 * out_row_pitch`` and ``ox0 * out_pix_pitch`` (one multiply stage, truncated to
the address width), forms ``out_base + oy0*out_row_pitch + ch0*e + ox0*out_pix_pitch``
(``e`` = 1 INT8, 2 BF16) in the next two cycles, then one pixel per cycle by addition: ``+ out_pix_pitch``, or the
next row start ``+ out_row_pitch`` when the column wraps. Addresses are ready
``2 + NUM_LANES`` cycles after acceptance, normally while the bank is still being
computed.

Lane pipeline
-------------

Parameter fields travel in the shared row pipeline and reach each lane at the stage that
uses them. One row enters per cycle; nothing stalls. Each stage holds at most one
multiply by a 16-bit operand (stage 4 holds two side by side, 32 x 17 and 32 x 16, each
as deep as a 16 x 16 multiply plus a wider final add) or two 32-bit adds. The binary32
cells of a lane advance only while a row of a layer with binary32 accumulators
(``layer.fp_acc``, below), BF16 output or FP8 output is in their stages (operand gating);
INT8 layers with INT8 output leave them still. The lane multiplier (stages 4 to 6)
advances with every row.

======= ==========================================================================
stage   operation (per lane)
======= ==========================================================================
1       ``a = acc + bias`` (32-bit wrap); ``d = res - res_zp`` (INT8 residual, else 0);
        binary32 accumulator: ``fadd(acc, bias)`` part 1
2       ``u = d * res_mult``; ``fadd`` part 2; INT32 accumulator: ``i2f(a)`` part 1
3       ``v = (u >>> res_shift) + u[res_shift-1]``; ``f`` = ``fadd`` or ``i2f`` result;
        FP8 residual element: ``f8bf(res)``
4       lane multiplier part 1: the partial products ``x * y[15:0]`` (32 x 17) and
        ``x * y[31:16]`` (32 x 16), with ``x, y = a, mult`` (INT8 rows) or the 24-bit
        significands of ``f`` and ``scale`` (binary32 rows); ``fmul``'s sign, exponent
        sum and special cases
5       part 2: the low 48 bits of the product and their carry
6       part 3: INT8 rows, the high 16 bits: ``t = a * mult`` exact; binary32 rows,
        normalization and rounding: ``g = fmul(f, scale)``
7       ``q = t >>> shift`` saturated to 26 bits; round bit ``t[shift-1]``;
        ``f2i(g)`` (binary32 accumulator, INT8 output) part 1; BF16 output with residual:
        ``g = fadd(g, bf2f(res))`` part 1 (FP8 output: ``bf2f(f8bf(res)) = f8f(res)``)
8       ``q``, round bit and ``v`` wait; ``f2i`` or the residual ``fadd`` part 2
9       INT8 output: ``y = clamp(q + round + v + out_zp, -128, 127)`` (``q`` is the
        integer result or ``f2i(g)`` without a round bit); BF16 output: ``y = f2bf(g)``;
        FP8 output: ``y = f2f8(g)``
10      PWL compares (FP8: of ``f8bf(y)``) and group popcounts; BF16 or FP8 NaN flag
11      segment ``i``
12      ``slope_i``, ``offset_i``
13      INT8: ``s = slope_i * y``; BF16: ``bmul(slope_i, y)``; FP8:
        ``bmul(slope_i, f8bf(y))``
14      INT8: ``z = clamp(((s + 128) >>> 8) + offset_i)``; BF16 and FP8: ``fadd`` part 1
        with ``bf2f(offset_i)``
15      BF16 and FP8: ``fadd`` part 2
16      BF16: ``z = f2bf(...)``; FP8: ``z = f2f8(...)``; FP8 clip bounds
        ``f2f8(bf2f(bound))`` (once per row, in ``ri_vpp_pipe``)
17      activation: none; ReLU; clipped ReLU; PWL (a BF16 or FP8 NaN ``y`` passes)
======= ==========================================================================

The lane multiplier serves both paths because a row takes exactly one of them: an INT8
row (INT32 accumulator and INT8 output) uses ``t`` and leaves the binary32 front still; a
row with a binary32 accumulator, BF16 output or FP8 output uses ``g`` and ignores ``t``.
Both products use the ``mult`` field (the binary32 ``scale`` of a binary32 layer), so the
record gives the multiplier its operand at stage 3 in either case. The binary32 product
is the significand product in the low 48 bits of the same array, normalized and rounded
exactly as the common cell ``ri_fp32_mul`` (unit bench ``vpp_mul`` compares the two on random,
special and tie operands, and the integer product against the exact 64-bit product).

``(t + 2^(s-1)) >> s`` equals ``(t >> s) + t[s-1]``, so rounding needs no 65-bit add and
cannot overflow; the residual shift uses the same identity. ``q`` is saturated to 26 bits
before the sum of stage 9: with ``|v| < 2^23`` that range is wide enough for the clamped
sum to be unchanged. (The numerics chapter's remark that any range wider than 12 bits
will do holds only without a residual; with one, 25 bits are the least.) The BF16
activations compare by value: ``-0 = +0``, a subnormal bound reads as zero (the flush
rule), a NaN value passes unchanged and a NaN bound is ignored.

Accumulator type (layer.fp_acc)
-------------------------------

The lane path is chosen per layer by two fields. ``layer.fp_acc`` (binary32 accumulators:
BF16 operands, or INT4 weights whatever ``dtype``; data formats chapter, Per-channel
parameters; numerics chapter, INT4 weights) selects, in ``ri_vpp_pipe``, the binary32
front's ``fadd(acc, bias)`` instead of ``i2f(acc + bias)``, the binary32 front for every
row (``i_fp``), and ``f2i(g)`` as ``q`` for an INT8 output (``i_fq8``); the records are
read with the BF16-operand meaning (FP32 bias at bytes 0-3, FP32 scale at bytes 4-7,
``shift`` unused), which needs nothing more, since the record's fields reach the lane
unchanged and the selected path gives them their meaning. ``layer.out_fmt`` selects, as
before, the output format, the record layout of the clip bounds, the residual format
(INT8 residual with ``res_mult``/``res_shift``/``res_zp``, or the BF16 residual ``fadd``)
and the output element size. ``layer.dtype`` is still used where it means the activation
element: the pooling reader's element size and pad value (a pool command has no INT4
weights), and nothing else in the post-processor. So an INT4 layer (W4A8 or W4A16) drains
binary32 running sums and takes exactly the steps of a BF16-operand layer with the same
``out_fmt``, ``act`` and ``residual_en``. For a pool command ``fp_acc`` equals ``dtype``
(BF16 pooled values are binary32), so pool commands run as before.

An INT4 job has ``nent <= E/2`` (the loop nest's passes of ``E/2`` block rows) and is
drained like any job: entries ``0 .. nent-1`` are requested on the drain port and row
``r`` of entry ``e`` is channel ``ch0 + 4e + r``. Which physical words an INT4 entry's
running sums occupy is the accumulator's (dataflow chapter, Weight groups: the sums of
logical entry ``e`` in physical entry ``e + E/2``); the drain port returns them for the
logical entry, so the post-processor has no INT4 state of its own.

FP8 output (layer.out_fp8)
--------------------------

``layer.out_fp8`` (with ``layer.out_fmt = 0``, asserted in ``ri_vpp_pipe``) selects the
numerics chapter's FP8 output for every operand type; ``layer.out_e5m2`` and
``layer.e5m2_inf`` give the format and the E5M2 overflow rule. The row takes the binary32
front as a BF16-output row does: ``f = i2f(acc + bias)`` (INT32 accumulators) or
``fadd(acc, bias)`` (``layer.fp_acc``: BF16 or FP8 operands, INT4 weights), then
``g = fmul(f, scale)`` in the lane multiplier. With ``residual_en`` the residual element
is one byte of the output format: it is decoded to ``f8bf(res)`` between stages 2 and 3,
where it only waits, and added as ``fadd(g, bf2f(f8bf(res)))``. Stage 9 gives
``y = f2f8(g)`` (``ri_fp_cvt_f2f8``, combinational, beside ``f2bf``) into bits [7:0] of
the lane value. The activation acts on the FP8 value at stage 17: ReLU gives ``0x00`` for
a value with the sign bit set that is not NaN; clipped ReLU compares ``f8bf(y)`` with the
record's BF16 bounds (flushed as for a BF16 output; a NaN bound never selects) and writes
a selected bound as ``f2f8(bf2f(bound))``, converted once per row by two cells in
``ri_vpp_pipe`` registered with stage 16, else ``y`` unchanged; PWL finds the segment from
``f8bf(y)`` against the table's BF16 keys (``ri_vpp_tbl`` takes BF16 entries for an FP8
output), forms ``bmul(slope_i, f8bf(y))`` at stage 13, adds ``bf2f(offset_i)`` in
stages 14-15 and rounds with ``f2f8`` at stage 16. A NaN ``y`` passes unchanged (``f2f8``
gives only the format's NaN, ``0x7F`` or ``0x7E``). Every FP8 value is decoded where it is
compared or multiplied (``ri_fp8_dec`` at stages 10, 13 and 17), so the lane carries one
byte, not its BF16 decode.

The record is the BF16-output record (``ch_param_bf16_t``: FP32 bias, FP32 scale, BF16
bounds), read and cached as every record. The element is one byte, exactly as an INT8
output, because ``layer.out_fmt`` is 0: the pixel addresses (``e = 1``), the transpose
buffer's byte lanes, strobes and write credits, and the residual reader's element size
and extraction are those of INT8 outputs, unchanged. The lane keeps 17 stages and one row
per cycle; the FP8 cells add no stage and no stall, and an INT8 or BF16 row takes the same
path as before (the FP8 selections are off). Pool commands never have the FP8 fields
(formats chapter, FP8 layers: reserved in a pool command), asserted at every pool job.

Transpose buffer
----------------

A row carries one channel for all pixels, while the output keeps each pixel's channels
as consecutive elements (HWC): one byte for INT8, two bytes for BF16. Per pixel the
buffer has a gather register (word data, byte strobes, poison per 64-bit sub-word,
byte-lane and word-address counters) and a pending register. Each row's element goes to
byte lane ``address mod WORD_BITS/8`` of the pixel's word (a BF16 element to that lane
and the next; on the job's first row the lane and word come from the pixel address). The
word completes at its last element's byte lane, or at the job's last row (a partial
word); it then moves to the pending register and gathering continues in the next word.

Write credits: each pixel has one credit, its free pending register. The controller
tracks every pixel's byte lane at issue time, knows which rows complete which pixels'
words, and issues a completing row only when all those pixels hold their credit; it is
returned when the pending word moves to the output register. A completed word therefore
never finds its pending register occupied (asserted) and the pipeline never stalls. With
every pixel completing together once per ``WORD_BITS/8`` bytes and ``NUM_LANES``
pending words draining one per cycle, credits cost no throughput while the write port
keeps up (BF16 completes a word every ``WORD_BITS/16`` rows).

Write port: the output register holds one word (address, data, byte strobes, poison per
sub-word) stable until ``i_wr_ready``; the lowest-numbered pending pixel is loaded next.
Strobes are one contiguous non-empty byte range (asserted). ``o_wr_poison[j]`` is set when
any byte written in sub-word ``j`` is poisoned. ``o_poison_cnt`` is registered: it is the
number of poisoned sub-words of the write accepted in the previous cycle (the command
processor adds it up; ``o_job_done`` comes after it). The gather, pending and output
registers are on a clock gated off while no row arrives and no pending word waits.

Poison
------

=============================================== ===========================================
source                                          outputs poisoned
=============================================== ===========================================
accumulator word poisoned or uncorrectable      that output element
residual element from a poisoned sub-word, or   that output element (residual layers)
its buffer word failing parity
parameter record read poisoned (either          every output of that channel in the job
sub-word) or failing its FIFO parity
PWL table word read poisoned, or a table entry  every output of the command's PWL rows
failing its parity                              (all channels, all jobs of the command)
drain-buffer value failing its parity           that output element
drain-buffer entry failing its control parity   every output of the entry
pending output word failing its data parity     the failing sub-words of that write
=============================================== ===========================================

A poisoned output element poisons the 64-bit sub-word it is written to (both bytes of a
BF16 element lie in one sub-word). Poison is data: it is counted on ``o_poison_cnt``, not
reported; only the parity errors below are reports.

Parity and error injection
--------------------------

Five storages carry even parity (errors chapter, Internal FIFO parity); each has its own
FIFO ID, so software can aim an injection at each of them:

===== ========================================= ======= ================================
ID    storage and parity bits                   field   on a parity error
===== ========================================= ======= ================================
16    parameter response FIFO (4 words): one    data    FIFO_DATA: the record is
      bit per 64-bit sub-word over data and             poisoned (every output of its
      poison                                            channel in the job)
17    residual word buffers (``NUM_LANES`` x 2  data    FIFO_DATA: the residual element
      words): one bit per sub-word over data            is poisoned (that output
      and poison                                        element)
18    pending output words: one bit per         data    FIFO_DATA: the failing sub-words
      sub-word over data and poison                     are written poisoned
18    pending output words: one bit over word   control FIFO_CTRL: the write is
      address and strobes                               dropped (command error)
19    PWL table (64 entries): one bit per       data    FIFO_DATA: every output computed
      entry over its comparison key, slope              with the table while the failing
      and offset                                        entry is in it is poisoned
20    drain buffer (two entries): one bit per   data    FIFO_DATA: the failing values'
      value over the value and its poison               outputs are poisoned
20    drain buffer: one bit per entry over its  control FIFO_CTRL: every output of the
      entry number and accumulator bank                 entry is poisoned; the command
                                                        aborts
===== ========================================= ======= ================================

IDs 16, 17 and 19 have a data field only; either value of ``inj_mask[5]`` injects into
them. The parity is computed when an entry is written and checked when it is used:

* ID 16: a record when it is presented to the row issue (both sub-words of the record);
  a failing word is reported once, at its first record presented (at Vision-inference a
  word holds two records, both poisoned when their sub-words fail).
* ID 17: a residual word at its first element used, reported once per word.
* ID 18: a pending word when it moves to the output register.
* ID 19: the table is checked as a whole, continuously, one cycle behind the registers
  (a registered OR of the 64 entry checks); no row uses the table within two cycles of
  a table write (asserted), so every row sees the check of the complete table. While
  any entry fails, every row of an activation-table (PWL) layer is issued poisoned, in
  every job of the command: exactly the outputs computed with the table while the
  failing entry is in it (the table is rewritten only by the next PWL command's first
  job). The error is reported once per table load, at the first PWL row issued.
* ID 20: both fields of a buffer entry at every row issued from it (the row's
  ``NUM_LANES`` values and the entry's control field). A failing value is issued
  poisoned; a failing control field poisons every value of the entry. Each field of an
  entry reports once. The entry's rows are still issued, so the pipeline and the write
  credits stay consistent until the command processor's flush.

Injection (``INJ_CTRL.TARGET = INJ_FIFO``, ``i_csr``): the next write into the storage
whose ID is ``inj_mask[4:0]`` (every write with EVERY) is stored with inverted parity:
ID 16 or 17, every sub-word of the next response word stored; ID 18, every sub-word
(data) or the control bit of the lowest-numbered pending word stored in that cycle; ID
19, the lowest-numbered table entry written in the next cycle that writes the table (a
table word carries ``WORD_BITS/64`` entries); ID 20, every value (data) or the control
bit of the next entry written into the drain buffer (from the accumulator or the pooling
reader). A single shot pulses ``o_inj_done``. The decision is the common cell
``ri_fifo_inj`` with five FIFOs, IDs 16 to 20 in order; the storages with one field
drive both of its write strobes and take either flip.

``o_err`` (``SRC_VPP``, ``addr`` and ``info`` zero) pulses the cycle after a detection;
when errors of both classes are detected in one cycle the report is FIFO_CTRL, and
detections in the same cycle give one report.

Flush and idle
--------------

``i_flush`` abandons the job: the controller returns to idle, the entry buffer, credits,
pipeline, residual buffers, pending words and output register are dropped (a write not
yet accepted is withdrawn), and nothing is released: the accumulator's own flush returns
both banks to the allocated state. Read responses still in flight are tracked and
discarded as they arrive; ``o_idle`` stays low until the last one. ``o_idle`` is high
when no job, read, row or write is in flight.

Unit boundary
-------------

No combinational path from an input to an output: ``o_drain_valid`` uses the registered
bank-full level, ``o_poison_cnt`` is registered, ``o_rd_valid``/``o_rd_addr`` are the
arbiter's port register and ``o_wr_*`` the transpose buffer's output register; behind
``i_rd_ready`` and ``i_wr_ready`` there are only register enables. ``o_err`` and
``o_inj_done`` are registers. The arbiter's choice between the residual and the pooling
reader is a registered copy of ``layer.is_pool``; the pooling reader's element type,
pooling kind, plane bounds and window size are registered from the layer as well, so no
input reaches its read decision or its adders in the same cycle. Both copies rely on the
layer being loaded at least one cycle before the first job of its command and held until
its last job is done (interfaces chapter, layer_t), which assertions check at every job
and read; while the unit is idle the copies follow ``i_layer`` but nothing acts on them,
so a layer that changes between commands while the unit is idle is harmless. The ports
added in this release: ``i_csr`` (``csr_t``, the injection fields), ``i_test_en``
(clock-gate test enable), ``o_inj_done`` (pulse).

Assertions
----------

Job handshake held until accepted and job fields in range; a pool job only for a pool
command; drain and release
only of a full bank; drain response exactly ``ACC_DRAIN_LAT`` cycles after its request
and only into a free buffer slot; every read response exactly ``SPM_RD_LAT`` cycles after
one tracked read; read requests (each requester and the port) stable until accepted;
parameter responses only with FIFO room; residual words only into a free slot, used only
when held, a row only with every residual element; credit returned only for a pixel that
spent it; no completion over an occupied pending register; the issue-time completion
flags agree with the gathered byte lanes; BF16 elements two-byte aligned; write stable
until accepted; strobes contiguous and non-empty; at most one pending word taken per
cycle; at most one injection per cycle; no FP8 field in a pool job, and an FP8 output
only with ``out_fmt = 0`` (``ri_vpp_pipe``).

Pooling reader
--------------

``ri_vpp_pool`` produces the values of a pool job (numerics chapter, Pooling) in place
of the accumulator drain. Ports, all on ``i_clk``:

* ``i_layer`` (``layer_t``, level), ``i_flush`` (drop the job; reads issued before it
  are dropped by position), ``o_idle`` (no job, read or entry in flight).
* ``i_start`` (pulse) with ``i_job`` (``vpp_job_t`` with ``pool`` set), from the
  controller when it accepts the job.
* Values: ``o_ent_valid``/``i_ent_ready``, ``o_ent_data [4][L][32]``,
  ``o_ent_poison [4][L]``: entries ``e = 0 .. nent-1`` in order; entry ``e`` row ``r``
  lane ``p`` is channel ``ch0 + 4e + r`` of pixel ``p`` of the group. INT8 values are
  INT32 (sign-extended maximum or sum); BF16 values are binary32 (``bf2f`` of the
  maximum or the ``fadd`` sum). A value is poisoned when any element read for it came
  from a poisoned sub-word.
* Reads: ``o_rd_valid``/``i_rd_ready``/``o_rd_addr``/``o_rd_tag`` (held until the
  arbiter takes the read into the port register), ``i_acc``/``i_acc_tag`` (the port
  accepted a read of this reader, with its slot fields), responses ``SPM_RD_LAT`` cycles
  after acceptance; ``o_rsp_mine`` marks the cycles that carry a response of this reader
  (the port is shared). The window origins and base addresses of the pixels come from
  ``ri_vpp_pool_org``.

Sequence. A start computes, one pixel per cycle in a three-stage pipeline, each pixel's
window origin ``(oy*stride - pad_top, ox*stride - pad_left)`` and its base address
``in_base + origin_y*in_row_pitch + origin_x*in_pix_pitch`` (global average: origin 0,
window ``in_h x in_w``). The slots start once pixel 0 is computed (four cycles after the
start); pixel ``p`` is computed ``p`` cycles after pixel 0 and its first slot comes at
least ``p + 1`` cycles after, so the slots never wait for the rest of the setup. The
job's entries are taken in blocks of one scratchpad
word of channels: ``WORD_BITS/32`` entries (``WORD_BITS/8`` INT8 channels: 32 at
Vision-inference, 8 at Sensor-hub) or ``WORD_BITS/64`` entries for BF16 (16 and 4
channels); the last block of a job may be shorter. Blocks are issued in groups: a group
is one block, except for a BF16 sum (average or global average) of a job of fewer than
three pixels (the global average has one), whose group holds up to ``NUM_LANES`` blocks
(one pixel) or ``NUM_LANES/2`` blocks (two pixels), as many as the job has left. Per
group: the group claims one of two accumulator banks (one cycle, the bank is cleared),
and the reader issues one slot per cycle, the job's pixels inner, then the group's
blocks, window positions (rows, then columns) outer. A slot is one block's channels of
one pixel at one position, the bytes from ``base + ky*in_row_pitch + kx*in_pix_pitch +
(ch0 + 4*first entry of the block)*element size``: one word read, or two when they
straddle a word boundary (the pixel pitch or the input base not a multiple of the word).
A position outside the input issues no read: average pooling adds ``pad_value`` to every
channel, maximum pooling skips it. The sequence computes each slot one cycle ahead (its
read decision from the bounds check, its word address, whether it straddles, its byte
offset) into an issue register, and the read request is that register; the read port
arbiter takes it into the port register (hand-off) and the slot's fields travel with the
read as its tag. A read slot leaves the issue register at the hand-off of its (last)
read; a slot without a read leaves when no read of the pooling reader waits in the port
register, so every slot reaches the accumulate stage in issue order, at most one per
cycle: a read slot in the cycle the port accepts its read (from the arbiter's
acceptance and tag), a slot without a read as it leaves.

The response of a slot's last read (with the kept first word of a straddling slot) is
aligned (a byte rotation by the slot's offset of the two words) and registered (extract
stage), then accumulated for every channel of the block at once: INT32 add or signed
maximum in one cycle (an INT8 accumulator may be updated in consecutive cycles, as the
global average of one pixel does), binary32 maximum by value (NaN sticky, ``+0`` above
``-0``) in one cycle, or binary32 ``fadd`` through one two-stage ``ri_fp32_add`` per BF16
channel of the block, written back two cycles after its operands were read, so a BF16
sum must not be updated twice within three cycles (asserted). The accumulators are
flip-flops (``ri_vpp_pool_acc``): two banks of ``WORD_BITS/8`` channels x ``NUM_LANES``
accumulator pixels of 32 bits (with poison, seen and NaN flags). Slot ``k`` of a position
updates accumulator pixel ``k``: in a group of ``G`` blocks over ``P`` pixels, block ``j``
pixel ``p`` is accumulator pixel ``j*P + p`` (BF16 uses the bank's first ``WORD_BITS/16``
channels), so the ``G*P`` slots of one position update ``G*P`` different sums, and each
sum still takes its elements in the window's raster order starting from ``+0.0``, the
numerics chapter's addition order, bit for bit. A group with fewer than three slots per
position (a last single block of a one- or two-pixel job) is padded with idle slots. A
group is complete three cycles after its last slot reached the accumulate stage; its
entries are then offered in order (entry ``e`` of the group is block ``e / B'``, its
channels ``4(e mod B') .. +3``, ``B'`` the entries of a BF16 block; lane ``p`` takes
accumulator pixel ``p + j*P``, an offset that only lanes 0 and 1 need), while the next
group fills the other bank.

Throughput: one slot per cycle while the port accepts a read per cycle, that is one word
of channels of one pixel per cycle (32 INT8 or 16 BF16 elements at Vision-inference);
a straddling slot takes two cycles; only a last single BF16 block of a one- or two-pixel
job takes three cycles per position. A pool job of ``nent`` entries, ``P`` pixels and
``W`` window positions takes about ``ceil(nent/B) * (W * P + 2)`` cycles (``B`` entries
per block; a BF16 sum of fewer than three pixels: ``W * max(3, G*P) + 2`` per group of
``G`` blocks) plus the setup of about 5 cycles and, after the last group, its entries
through the row pipeline (four rows per entry). The parameter reader shares the port (one record word per
two channels at Vision-inference).

Measured (Vision-inference, private check from the top-level bench, from the command's
doorbell to its completion record, input elements consumed per cycle: every element of
a window position inside the input counts once per output pixel; the operands resident,
the bus ideal):

=================================================== ========== ======== ============
pool command (64 channels, 32 x 32 input, HWC,      elements   cycles   elements per
dense)                                                                  cycle
=================================================== ========== ======== ============
INT8 max 3 x 3, stride 2, padding 1 (16 x 16 out)   141,376    6,574    21.5
INT8 global average                                 65,536     2,213    29.6
BF16 max 3 x 3, stride 2, padding 1                 141,376    11,139   12.7
BF16 global average                                 65,536     16,518   4.0
=================================================== ========== ======== ============

The target (Vision-inference) is 80 % of 16 elements per cycle, 12.8: both INT8 cases
meet it. The previous reader (four channels of one pixel per slot, one slot per cycle)
was bounded by 4 elements per cycle. BF16 blocks are half as wide (16 channels); the
figures above were measured before the block groups and the early start of the slots,
when the BF16 global average (one pixel) followed every slot by two idle slots (the fadd
spacing). With the groups its four blocks (64 channels) are one group of four slots per
position, so the BF16 global average, like the BF16 3 x 3 average, is bounded by the read
port's 16 elements per cycle. The asserted tests ``perf_pool_max_v``, ``perf_pool_gap_v``
(INT8), ``perf_pool_avg_bf16_v`` (BF16 3 x 3 stride-2 average, padding 1) and
``perf_pool_gap_bf16_v`` (BF16 global average) measure the same layers from the command's
dispatch to its completion record, outputs checked against the reference model
(``make test``, this version): INT8 maximum 23.45 elements per cycle (141,376 in 6,028
cycles), INT8 global average 30.52 (65,536 in 2,147), BF16 average 13.50 (141,376 in
10,474; 84.4 % of 16), BF16 global average 15.53 (65,536 in 4,219; 97.1 %). The BF16
average is bounded by the read port (one word of 16 channels per cycle) and the job
overhead (about 80 cycles per job of 16 pixels: the last group's rows through the lane
pipeline and the writes, then the next job's acceptance and setup).

Hook-up. The controller accepts a pool job like a compute job (parameter prefetch and
pixel addresses start), pulses ``i_start``, takes entries from the reader into its
two-entry buffer instead of draining a bank, and neither waits for nor releases a bank.
The reader uses the residual reader's slot of the read-port arbiter (pool commands have
no residual). For maximum pooling the controller replaces the record's bias by 0 (INT8)
or ``-0.0`` (BF16, ``fadd(x, -0) = x``), and the INT8 multiplier and shift by 1 and 0,
so the lanes give ``q = acc`` and ``f = acc`` as the numerics chapter requires.

Assertions: read held until handed off, only a handed-off read accepted, a slot without
a read never entering beside an accepted read, entry held until taken, start only when
idle and only for a pool job with non-empty fields, the registered layer decode matching
the layer at the start, no BF16 sum updated twice within three cycles, a group of one
block unless interleaved BF16 sums, within the accumulator pixels, a slot's pixels in
range, a lane offset only in an interleaved group, a bank cleared only when free, the
origin walk not paused after its first pixel.

Verification
------------

FP8 output. FP8 layers and FP8 outputs run at the top level in the FP8 tests of ``make
test`` (``dv/tests/fp8``), and the output-path unit bench ``ri_tb_vpp_out``
(``vpp_out_fp8*``) sets ``layer.out_fp8``. On the RTL that added the FP8 output path,
before either existed, a private bench (not part of the repository) drives ``ri_vpp_pipe``
with ``ri_vpp_tbl`` in both configurations: 200 random layers per seed, six in ten with
an FP8 output (E4M3 or E5M2, either overflow rule, INT32 or binary32 accumulators, every
activation, residual on or off, random BF16 tables, bounds and residual bytes, operands
with few significant bits so that ties occur), the others INT8 or BF16 outputs with
``out_e5m2`` and ``e5m2_inf`` at random; rows with random bubbles, masks and poison. Each
FP8 lane value and its poison is checked against the numerics chapter's FP8 output steps
composed from the reference model's ``ri_fp`` and ``ri_fp8`` functions; every INT8 and
BF16 row against the previous ``ri_vpp_pipe`` (a renamed copy of the committed RTL) bit
for bit. Seeds 1 to 3 (Sensor-hub) and 4, 5 (Vision-inference) pass: 10,833 to 13,130
FP8 rows and 7,086 to 9,002 INT8 and BF16 rows per seed, the FP8 results including NaN,
saturated or infinite, zero and subnormal values and 279 to 1,756 exact ties of ``g``
per seed (at least ten of each required). Planted faults in copies, each failing on
seed 1: ``e5m2_inf`` ignored at stage 9, the residual byte not decoded, the lower clip
bound written as the upper, the binary32 front not advanced for FP8 rows, the PWL key of
the byte instead of ``f8bf(y)``, the table's keys in the INT8 mode, ``bmul`` of the
byte, ReLU giving ``0x80``; and a BF16 output's clip bounds read in the INT8 layout
(caught by the comparison with the previous pipe). A second private bench drives
``ri_vpp_top`` alone with FP8-output layers: 60 commands per seed of one job at the
origin (so each loads its PWL table), ``out_c`` 1..40, one to ``NUM_LANES`` pixels,
padded pixel and row pitches, random output base, records, tables and residual bytes in
a scratchpad model with random read and write ready, and a modelled accumulator drain.
Every byte written is checked against the same composed steps, with the record, table
and residual read from the memory model, and every expected byte must be written exactly
once and no other. Seeds 1 to 3 (Sensor-hub, 3,239 to 3,325 bytes per seed) and 4, 5
(Vision-inference, 9,605 and 10,737) pass; planted faults in copies (the table keys in
the INT8 mode, an FP8 output's clip bounds read in the INT8 layout, ``out_e5m2`` not
connected) each fail on seed 1. No job of that bench is a later job of a pass, so the
record cache was not used with an FP8 output. With the FP8 path in
place the unit bench ``dv/unit/vpp`` (11 runs) passes, and every Sensor-hub line of
``make test`` (``--filter '_s$'``) passes except the four known failures listed in the
README, which fail as listed; the Vision-inference top-level tests were not rerun.

Parameter start register, shared rounding cell, pooling groups (this version). The unit
bench ``ri_tb_vpp_pool`` (runs ``vpp_pool_vis``, ``vpp_pool_vis2``, ``vpp_pool_sen``,
``vpp_pool_sen2``) drives the pooling reader with a read-port model (port register, random
acceptance, responses ``SPM_RD_LAT`` cycles later, a random poison bit per sub-word) and a
random entry consumer: 150 random pool jobs per seed (INT8 or BF16; maximum, average with
padding or global average; one to ``NUM_LANES`` pixels, one and two pixels drawn often;
channel offsets and pitches that straddle words; BF16 elements near 1 with zeros,
subnormals, infinities and NaNs among them), every value and its poison against the
numerics chapter's pooling rules computed in the bench (BF16 sums with the floating-point
bench's C reference for ``fadd`` and ``bf2f``, in window raster order from ``+0.0``). It
requires some jobs with interleaved blocks (39 to 49 per seed) and a BF16 global average
of 64 channels over an 8 x 8 plane within 1.15 cycles per position and block (measured:
287 cycles for 4 blocks at Vision-inference, 1,046 for 16 at Sensor-hub, start to last
entry). All four pass; a planted fault that leaves the hand-over's pixel offset at 0 fails
on seed 1. The benches ``vpp_param_*``, ``vpp_tbl_*`` and ``vpp_mul*`` pass, and the
floating-point bench's six runs (``fp_fadd`` to ``fp_f2bf``) pass with
``ri_fp32_mul_rnd`` added to its file list. Sensor-hub top-level tests ``pool_int8_s``,
``pool_bf16_s``, ``pool_stall_s``, ``pool_k4to7_int8_s``, ``pool_k4to7_bf16_s``,
``act_int8_s``, ``act_bf16_s``, ``residual_int8_s``, ``residual_bf16_s``,
``fused_int8_s``, ``fused_bf16_s``, ``int8_bf16out_s``, ``bf16_int8out_s``,
``poison_feat_s``, ``err_fifo_data_s`` and ``matmul_s`` pass against the reference model,
and at Vision-inference ``perf_pool_max_v``, ``perf_pool_gap_v``,
``perf_pool_avg_bf16_v``, ``perf_pool_gap_bf16_v`` (figures under Pooling reader),
``pool_int8_v``, ``pool_bf16_v``, ``pool_stall_v``, ``pool_k4to7_int8_v``,
``pool_k4to7_bf16_v``, ``conv1x1_v``, ``bf16_matmul_v``, ``residual_bf16_v``,
``act_int8_v`` and ``err_fifo_data_v``.

Parity IDs, pooling on full words, registered read port and record cache (this
version): the top-level tests ``conv1x1``, ``bf16_matmul``, ``int8_bf16out``,
``bf16_int8out``, ``act_int8``, ``act_bf16``, ``residual_int8``, ``residual_bf16``,
``fused_int8``, ``fused_bf16``, ``pool_int8``, ``pool_bf16``, ``pool_stall`` and
``poison_feat`` pass in both configurations (``_v``, ``_s``), checked byte for byte
against the reference model. The pooling and BF16 residual figures above come from a
private variant of the top-level BF16 performance test (not part of the repository).
The unit bench ``dv/unit/vpp`` (``ri_tb_vpp_param``, runs ``vpp_param_vis``,
``vpp_param_vis2``, ``vpp_param_sen``) drives the parameter reader behind the read-port
arbiter with a scratchpad model of random read ready and a random record consumer, over
commands of one to several passes and one to four pixel groups per pass: every record
and its poison against the memory image, the table words of a command's first job, the
record words read per job (all of them for a pass's first job, after a flush and on a
command whose region was rewritten; none for a later job of a pass at
Vision-inference), and one report with the poison of that word's records for a word
injected in the FIFO (from the scratchpad or from the cache). Seeds 1 to 6 pass in both
configurations (Vision-inference: 36 to 55 jobs per seed, 15 to 29 from the cache, 4 to
9 injections into cached words). Planted faults in a copy of ``ri_vpp_param``: the cache
never used, the injection not applied to cached words, the cache write address not
advanced, the flush not emptying the cache, each fail on seeds 1 and 2; the cache used on
a command's first job fails on seed 2 only (seed 1 rewrites no region under the same
key); dropping the word count from the key is not detected (within a command a pass's
first word determines its count, so the compare is redundant).

Accumulator type (``layer.fp_acc`` in place of ``dtype`` for the lane path, this
version): lint (Verilator ``-Wall`` and slang, both configurations) is clean, and the
Sensor-hub tests ``bf16_matmul``, ``bf16_dw``, ``int8_bf16out``, ``bf16_int8out``,
``act_bf16``, ``residual_bf16`` and ``pool_bf16``, and the Vision-inference tests
``bf16_dw_v``, ``bf16_int8out_v`` and ``pool_bf16_v``, pass against the reference model
with it (runs in the command processor chapter, Verification status). For every layer of
those tests ``fp_acc`` equals ``dtype``, so they show that the selection is unchanged for
INT8, BF16 and pool layers. The INT4 case, binary32 sums with an INT8 ``dtype``, runs in
the INT4 top-level tests of ``make test`` (``dv/tests/int4``).

Lane multiplier (this version): the unit bench ``ri_tb_vpp_mul`` (runs ``vpp_mul``,
``vpp_mul2``) feeds ``ri_vpp_mul`` 20,000 rows per seed, INT8 or binary32 at random, with
bubbles: INT8 rows against the exact signed 64-bit product computed in the bench, binary32
rows against the common cell ``ri_fp32_mul`` fed the same operands (zero, subnormal,
infinite, NaN, overflowing, flushing and tie operands among them; at least ten exact ties
per run are required), and the result held through bubbles. Planted faults in a copy: the
rounding without its tie-to-even term fails (32 errors on seed 1, after the tie class was
added; the first version of the bench without it passed), the high word without the
sign of the low partial product fails. A private bench (not part of the repository) ran
the row pipeline of this version and of the previous one (renamed copies) side by side
at Vision-inference on the same random rows (40 layers per seed over the four operand and
output combinations, every activation, residual on or off, random PWL tables): seeds 1 to
3, about 63,500 rows of 16 lanes each, no output differs; the high-word fault above gives
2,877 differing rows on seed 1. The top-level tests of the post-processor
(``--filter '(pool|act|res|bf16|fmt|feat|poison|perf_pool|perf_bf16).*_v$'``, 36 tests)
pass at Vision-inference, with the same ``perf_bf16_res_v`` (96.8%), ``perf_pool_max_v``
(22.5 per cycle) and ``perf_pool_gap_v`` (30.3 per cycle) figures as before; every
Sensor-hub top-level test (``--filter '_s$'``, 100 tests) passes except
``err_race_count_s``, a known issue of the scheduler unrelated to this unit.

Per-job output base (previous version): a private bench (not part of the repository)
drives ``ri_vpp_top`` alone in both configurations with 12 random layers per seed (INT8 or
BF16 output, ``out_c`` 1..40, padded pixel and row pitches, residual on or off, up to four
entries per pass) and gives every job a random base (the previous job's base one time in
four), so consecutive jobs, and passes over the same pixels, change ``out_base``;
``layer.out_base`` is random and unrelated. The accumulator, read port and write port are
modelled with random read and write ready. After each job it checks that the bytes written
are exactly the job's elements at ``out_base + oy*out_row_pitch + ox*out_pix_pitch + m*e``
and that the residual reads are exactly the words of ``res_base + oy*out_row_pitch +
ox*out_pix_pitch + ch0*e`` onwards, both computed in the bench; every other read must lie
in the parameter region. Seeds 1 to 3 pass (Sensor-hub 92 to 104 jobs, Vision-inference 35
to 54 jobs per seed). At Sensor-hub, seed 1, the previous RTL (``layer.out_base``) fails
4,218 checks, and a planted fault that keeps the residual offset ``res_base -
layer.out_base`` fails 64. The same bench checked INJ_FIFO on the storages then numbered
11 (parameter response FIFO and residual word buffers, one shared ID; now IDs 16 and 17)
and 12 (pending output words, now ID 18): single-shot data, single-shot control and
every-write data; at that time a shot into a word holding two parameter records gave two
reports (now one). That bench was not rerun on the present numbering, nor on IDs 19 and
20; on the same seeds (4 and 5) the previous RTL with ``ri_vpp_inj`` gave the same report
classes, report counts and ``o_inj_done`` pulses for every single-shot case; the
every-write counts differ with the write traffic, which changes with the addresses.

Memory guard (this version): the unit uses the flow's limit (4,096 bits, no raise in
``syn/config.mk``). Yosys (``read_slang``, ``proc``, ``memory_collect`` on
``ri_syn_vpp``, Sensor-hub) collects two memories only: the parameter response FIFO
(4 x 66 bits) and each lane's three-entry INT8 delay (3 x 8 bits); the row pipeline,
the pooling accumulators and the per-pixel origins are packed flip-flops. The same check
at Vision-inference did not finish within 20 minutes and is not reported; there the
record cache is a RAM wrapper (macros), and the largest flip-flop array Yosys could
collect is the response FIFO (4 x 264 bits). The unit's ``make synth`` runs pass the flow's
memory check (README, synthesis table).

The pooling reader issues its reads from a register (Pooling reader), so no path runs
from ``i_layer`` to ``o_rd_addr`` or ``o_rd_valid``.

Area and timing
---------------

The limit is the requirements' layout bound: a Sensor-hub unit that ``make pnr`` lays out
has at most 50,000 synthesized cells. Cells, area and setup slack of both configurations:
(README, synthesis table). In the ``make synth`` run with the FP8 output path but before
the pooling accumulators' read moved to the extract stage and the controller's last
channel was formed from registers (vpp:1): 16,944 flip-flops (16,849 before the FP8
output path), 2 clock-gate cells with +1,694.9 ps at their enables, no input-to-output
path; the worst path was a job input path, from ``i_layer`` through the controller's
record count (``ch0 + 4*nent`` against ``out_c``, ``out_c - ch0``) into its last-channel
register ``ch_last_r`` (``ch0 + nrec - 1``), 43 levels, with the 30 % input delay, which
the controller now removes by loading ``ch_last_r`` one cycle after the acceptance from
the registered ``ch0`` and record count. The worst register-to-register path of that run
was in a lane's residual ``fadd`` (an existing cell). OpenSTA on the same netlist (WC,
ideal clock; a private script, not part of the repository) gives the FP8 paths of lane 0
at least +540.0 ps: into stage 9 (``f2f8`` beside ``f2bf`` and the INT8 sum) +597.9 ps,
into the lane output register (FP8 activation) +540.0 ps, into the residual registers
+753.8 ps, into the PWL ``f2f8`` register +1,392.0 ps, into the clip-bound conversion
registers of ``ri_vpp_pipe`` +1,509.5 ps.

Where the cells are, from runs of earlier RTL with the same flow settings. Before the
shared lane multiplier (204,694 cells, 17,529 flip-flops in the flat run), a
hierarchical synthesis (``SYNTH_HIERARCHICAL``, cells and flip-flops counted per module;
226,606 cells and 17,701 flip-flops in all, as the module boundaries stop some
optimization):

==================== ========= ============ ===============================================
block                cells     flip-flops   largest parts
==================== ========= ============ ===============================================
4 lanes              145,260   6,988        per lane: integer 32 x 32 product (about
                                            6,000), PWL compares and 64:1 slope and offset
                                            selection (about 7,000), ``fmul`` 4,442, three
                                            ``fadd`` 6,676, ``i2f``, ``f2i``, ``bmul``
pooling reader       35,847    3,191        accumulators 2 x 8 x 4 x 32 bits with their
                                            update and read selects; four ``fadd``
PWL table            14,164    3,203        64 entries with keys, the continuous parity
                                            check of every entry
controller           10,014    1,228        drain buffer (two entries of 16 values)
residual reader      6,127     706
transpose buffer     5,080     791
top, row pipeline    3,931     938
addresses            3,463     242
parameter reader     2,450     414
==================== ========= ============ ===============================================

The lane multiplier (Lane pipeline) removes the lane's separate ``fmul`` multiplier. With
it (188,800 cells in the flat run) a lane on its own (``ri_vpp_lane`` as the design, the
flow's settings) was 30,003 cells (3,509 um2, 1,555 flip-flops), register-to-register
slack +505.9 ps, the multiplier's first stage +551.9 ps (OpenSTA on the synthesized
netlist at the WC corner, ideal clock). The rest of the unit, synthesized with the four
lanes as black boxes, was 73,482 cells: pooling reader 28,602, PWL table 14,097,
controller 9,978, transpose buffer 4,811, the lanes' port drivers and glue 4,275, residual
reader 4,161, row pipeline 2,889, addresses 2,267, parameter reader 2,122 (the figures per
block come from the output-net names of the flat netlist, an attribution, not a
hierarchical count).

The unit as a whole is far above the limit at Sensor-hub, and no change of its
microarchitecture that keeps the features and the one row per cycle brings it there: four
lanes alone need about 120,000 cells. The requirements let ``make pnr`` lay out a repeated
unit once; with the lane as that unit, the lane (30,003 in the runs above) meets the limit
and the rest (73,482) does not, by the pooling reader and the PWL table. The lane's ports
are mostly the PWL table (3,136 of about 3,400 input bits), a dense pin edge for a block
of its size; its inputs come from registers of the row pipeline and the table.
