Attention
=========

This chapter specifies the attention command of the next release: one command computes
``O = softmax(c * Q K^T + mask) V`` for ``H`` query heads with a streaming softmax, in
the order and at the places that "Rialto-NPU architecture" (the block-level decisions),
section 12.3, fixes. It gives the descriptor and its checks, the dataflow of both
configurations, and the arithmetic bit for bit, so that the RTL and the reference model
can be written from it. The units do not implement the command yet: an attention
descriptor is rejected today with ``DCHK_OPCODE`` (command processor chapter), and the
unit changes listed under Unit changes are still to be made.

Notation: ``L = NUM_LANES`` (16 Vision-inference, 4 Sensor-hub) queries per query block,
``BK = 64`` keys per key block in both configurations, ``E`` accumulator entries per bank
(128 Vision-inference, 32 Sensor-hub), ``KSE`` BF16 elements per K-slice (``WIN_CH/2``:
32 Vision-inference, 8 Sensor-hub). ``fadd``, ``fmul``, ``bmul``, ``f2bf``, ``bf2f`` and
``f2i`` are the operations of the numerics chapter (binary32 with round to nearest even,
flush, canonical NaN ``0x7FC00000``, BF16 NaN ``0x7FC0``). ``neg(a)`` flips the sign
bit of ``a``.

Descriptor
----------

Opcode ``0x04`` (attention). Word 0 is the common word of the data formats chapter
(``irq_en``, ``tag``); bits ``[15:10]`` are reserved (must be zero) in an attention
descriptor, and an attention command always waits for every write of the earlier
commands before its first read, whatever ``wait_prev`` says, as DMA and pool commands do.

===== ======== ============== ==========================================================
word  bits     field          meaning
===== ======== ============== ==========================================================
1     [1:0]    dsel           head dimension ``d``: 0 32, 1 64, 2 128 (3 rejected)
1     [2]      causal         1: key ``j`` masked for query ``i`` when ``j > i + Lk - Lq``
1     [8]      dtype          operand type of Q, K and V: 1 BF16 (0 rejected; FP8 takes
                              this field when FP8 exists)
1     [9]      out_fmt        0 INT8 output (requantized), 1 BF16 output
1     [11:10]  act            0 none, 1 ReLU, 2 clipped ReLU, 3 PWL table
1     [23:16]  h              query heads ``H``, 1..255
1     [31:24]  hkv            key/value heads ``Hkv``, 1..255; ``H`` a multiple of ``Hkv``
2     [19:0]   q_base         scratchpad address of Q element (head 0, query 0, dim 0)
2     [31:20]  p_buf          P buffer base in 256-byte units (Dataflow, P buffer)
3     [19:0]   k_base         K element (head 0, key 0, dim 0)
3     [31:20]  param_buf      per-channel parameter records in 256-byte units
4     [19:0]   v_base         V element (head 0, key 0, dim 0)
5     [19:0]   o_base         O element (head 0, query 0, dim 0)
6     [19:0]   q_row_pitch    bytes between queries of a head
7     [19:0]   k_row_pitch    bytes between keys of a head
8     [19:0]   v_row_pitch    bytes between keys of a head
9     [19:0]   o_row_pitch    bytes between queries of a head
10    [19:0]   q_head_pitch   bytes between query heads
11    [19:0]   k_head_pitch   bytes between key heads
12    [19:0]   v_head_pitch   bytes between value heads
13    [19:0]   o_head_pitch   bytes between output heads
14    [31:0]   scale          softmax scale ``c``, binary32, positive and normal
15    [15:0]   lq             query length ``Lq``, >= 1
15    [31:16]  lk             key length ``Lk``, >= 1
===== ======== ============== ==========================================================

All other bits are reserved and must be zero (words 4 to 13 bits ``[31:20]``, word 1 bits
``[7:3]`` and ``[15:12]``). Tensors are plain row-major in the scratchpad, little-endian
BF16 elements: Q element ``(h, i, t)`` (head, query, dimension) is at ``q_base +
h*q_head_pitch + i*q_row_pitch + 2t``; K and V element ``(g, j, t)`` at ``k_base +
g*k_head_pitch + j*k_row_pitch + 2t`` (``v_`` likewise); O element ``(h, i, t)`` at
``o_base + h*o_head_pitch + i*o_row_pitch + e*t`` with ``e = 2`` for BF16 and ``1`` for
INT8 output. Query head ``h`` uses key/value head ``g = floor(h / G)``, ``G = H / Hkv``
(grouped-query attention; ``Hkv = H`` is multi-head attention, ``Hkv = 1`` multi-query).
The K and V tensors may hold more keys than ``Lk``: rows ``j >= Lk`` are never read.

Output channel ``t`` (``0 .. d-1``) takes the 16-byte parameter record at ``PR + 16t``,
``PR = 256*param_buf``, with the layout of BF16 operands (FP32 bias, FP32 scale, INT8
output fields or BF16 clip bounds; data formats chapter), the same records for every
head; with ``act = 3`` the 64-entry activation table follows at ``PR + 16d``. There is no
residual add.

Descriptor checks. An attention descriptor passes the opcode and reserved-bit checks
(codes 0x01, 0x02; 0x04 becomes a known opcode) and then the checks below, in this order;
the first that fails is reported with class DESC, the code and the descriptor word as
for every descriptor check (command processor chapter), and the command is not
executed. Extents are computed without wrapping (28 bits suffice), ``SPM`` is the
scratchpad size in bytes, ``e`` the output element size. Codes 0x78..0x7A are the FP8
checks; attention takes 0x80..0x93.

====== =================== ==== ==========================================================
code   name                word condition that fails
====== =================== ==== ==========================================================
0x80   DCHK_ATT_DSEL       1    ``dsel == 3`` (head dimension not 32, 64 or 128)
0x81   DCHK_ATT_DTYPE      1    ``dtype == 0`` (operand type not supported)
0x82   DCHK_ATT_HEADS      1    ``h == 0`` or ``hkv == 0``
0x83   DCHK_ATT_GROUP      1    ``h`` not a multiple of ``hkv`` (also ``hkv > h``)
0x84   DCHK_ATT_LQ         15   ``lq == 0``
0x85   DCHK_ATT_LK         15   ``lk == 0``
0x86   DCHK_ATT_SCALE      14   ``scale`` not a positive normal binary32 (sign set, zero,
                                subnormal, infinity or NaN)
0x87   DCHK_ATT_Q_ALIGN    2    ``q_base``, ``q_row_pitch`` or ``q_head_pitch`` odd
                                (the word is that of the first odd field)
0x88   DCHK_ATT_K_ALIGN    3    ``k_base``, ``k_row_pitch`` or ``k_head_pitch`` odd
0x89   DCHK_ATT_V_ALIGN    4    ``v_base``, ``v_row_pitch`` or ``v_head_pitch`` odd
0x8A   DCHK_ATT_O_ALIGN    5    BF16 output and ``o_base``, ``o_row_pitch`` or
                                ``o_head_pitch`` odd
0x8B   DCHK_ATT_O_PITCH    9    ``o_row_pitch < e*d`` (output rows would overlap)
0x8C   DCHK_ATT_Q_RANGE    2    ``q_end = q_base + (H-1)*q_head_pitch +
                                (Lq-1)*q_row_pitch + 2d`` above ``SPM``
0x8D   DCHK_ATT_K_RANGE    3    ``k_end = k_base + (Hkv-1)*k_head_pitch +
                                (Lk-1)*k_row_pitch + 2d`` above ``SPM``
0x8E   DCHK_ATT_V_RANGE    4    ``v_end`` (as ``k_end`` with the ``v_`` fields) above
                                ``SPM``
0x8F   DCHK_ATT_O_RANGE    5    ``o_end = o_base + (H-1)*o_head_pitch +
                                (Lq-1)*o_row_pitch + e*d`` above ``SPM``
0x90   DCHK_ATT_P_RANGE    2    ``256*p_buf + 4*L*BK`` above ``SPM``
0x91   DCHK_ATT_PARAM      3    ``PR + 16d`` (``+ 512`` with ``act = 3``) above ``SPM``
0x92   DCHK_ATT_P_OVERLAP  2    the P buffer ``[256*p_buf, 256*p_buf + 4*L*BK)`` overlaps
                                ``[q_base, q_end)``, ``[k_base, k_end)``,
                                ``[v_base, v_end)``, ``[o_base, o_end)`` or the parameter
                                records ``[PR, PR + 16d (+ 512))``
0x93   DCHK_ATT_O_OVERLAP  5    ``[o_base, o_end)`` overlaps the Q, K or V range or the
                                parameter records
====== =================== ==== ==========================================================

Ranges are half-open address intervals from the base to the end above (a strided tensor
counts as the whole interval). Code 0x83 is made without a divide: the command processor
forms ``G`` by eight steps of shift-and-subtract of the 8-bit fields (a remainder left
fails) during its multi-cycle check sequence, which already forms the 20 x 16-bit
products the extents need. ``G``, ``d``, ``c`` and the extents are kept in the layer
register of the command. Overlapping O heads (``o_head_pitch`` below the span of a
head) are not checked; the outputs are then those of the last write in the order of
Dataflow.

Dataflow
--------

Accumulator layout. In an attention command the accumulator's two banks are divided into
regions instead of alternating per pixel group:

* Score buffer ``b`` (``b`` = 0, 1): entries ``0 .. BK/4-1`` of bank ``b``. Entry ``e``
  row ``r`` lane ``p`` holds the score of key ``j0 + 4e + r`` of the key block and query
  ``i0 + p`` of the query block. Key block number ``n`` (counted from 0 in each query block
  over the blocks that are computed) uses score buffer ``n mod 2``.
* O region: output entry ``o`` (dimensions ``4o .. 4o+3``, ``o = 0 .. d/4-1``) is entry
  ``E/2 + floor(o/2)`` of bank ``o mod 2``; row ``r`` lane ``p`` holds ``O`` of dimension
  ``4o + r`` and query ``i0 + p``. The region takes at most 16 entries per bank, beside
  the 16 of a score buffer (Sensor-hub: exactly its 32 entries at ``d = 128``).

Valid bits are cleared per region: a score buffer when its key block starts, the O region
when its query block starts. The accumulator's drain path and its update path never use
the same bank in the same cycle (each bank's macros have one read port); the schedule
below keeps to this.

P buffer. Two buffers of ``L*BK`` BF16 values at ``PB[b] = 256*p_buf + 2*L*BK*b``
(4 KiB in all Vision-inference, 1 KiB Sensor-hub). Element (lane ``p``, key ``j0 + k``)
of buffer ``b`` is at ``PB[b] + 2*BK*p + 2k``: the activation layout of the window with
pixels = lanes (pixel pitch ``2*BK``) and channels = keys of the block. Key block ``n``
uses P buffer ``n mod 2``. The P buffer is only read by the window and only written by
the softmax stage; its contents after the command are not defined.

Plain-matrix jobs. The weight stream decoder's plain-matrix mode (architecture, section
12.3) reads a row-major matrix ``{base, row pitch, rows, columns}`` as dense 4 x 4 tiles
with pattern ``0xFFFF``, count 16 and the values in tile element order, without metadata;
elements of rows at or beyond ``rows`` or columns at or beyond ``columns`` are zero and
not read, and tiles wholly outside are not delivered. Only bounds are checked (the
descriptor check covers them). Transposed mode delivers tile ``(R, C)`` of the transpose:
element ``(r, c)`` of the delivered tile is element ``(4C + c, 4R + r)`` of the stored
matrix. Tiles go through the bitmap scheduler, the BF16 slot grouping and the quad sums
of the compute dataflow chapter unchanged.

* Score job of key block ``j0`` (head ``g = floor(h/G)``): weights = K as stored (output
  channel = key, reduction over ``d``), base ``k_base + g*k_head_pitch +
  j0*k_row_pitch``, row pitch ``k_row_pitch``, rows ``nk = min(BK, Lk - j0)``, columns
  ``d``; block rows ``0 .. ceil(nk/4)-1`` are entries of the score buffer; activations =
  Q of the query block (pixels = queries ``i0 .. i0+np-1``, ``np = min(L, Lq - i0)``,
  pixel pitch ``q_row_pitch``, channels ``d``, base ``q_base + h*q_head_pitch +
  i0*q_row_pitch``), ``d/KSE`` K-slices in increasing order.
* Output job: weights = V transposed (output channel = dimension, reduction over keys),
  base ``v_base + g*v_head_pitch + j0*v_row_pitch``, row pitch ``v_row_pitch``, rows
  ``nk``, columns ``d``, transposed; block rows ``0 .. d/4-1`` are the O entries;
  activations = the P buffer of the block (``np`` pixels, channels ``4*ceil(nk/4)``),
  ``ceil(4*ceil(nk/4)/KSE)`` K-slices in increasing order.

Loop nest (the command processor expands it; ``G``, the base additions and the masks
are counters and adders, with no divide)::

  for head h = 0 .. H-1                     (kv head g = floor(h/G), a counter)
    for query block i0 = 0, L, 2L, .. < Lq (np = min(L, Lq - i0) queries)
      m = -inf, l = +0 per lane; O region cleared
      jmax = Lk-1, or min(Lk-1, i0+np-1 + Lk-Lq) when causal
      for key block j0 = 0, BK, .. <= jmax  (key blocks after jmax are skipped)
        score job (S = K Q^T)                -> score buffer n mod 2
        softmax drain of the score buffer    -> P buffer n mod 2, m, l, alpha
        rescale of the O region by alpha     (not for the first block)
        output job (O += V^T P)              <- P buffer n mod 2
      output drain of the O region: O * (1/l) through the output path -> O tensor

Skipped key blocks. A key block whose every key is masked for every query of the query
block (with a causal mask, every block after the one holding key ``jmax``; if ``jmax < 0``
no block) is skipped: no job, no drain, no rescale. The masks never mask a block before
the last computed one wholly, so only trailing blocks are skipped. A query block with no
computed block writes the output path's value of ``+0`` (Numerics, special cases).

Block maximum. The score job's last K-slice marks the slot group that carries the last
tile of each block row's segment (``smax``); its writes are the final scores of that
entry row. As those writes leave the accumulator's update path, a maximum unit per lane
folds each written word that is not masked (Masks, below; the key and query indices come
from the entry, row and lane) into the lane's block maximum ``smax_p``, which starts at
``-inf`` when the score buffer is cleared. No extra pass reads the scores. The maxima go
to the softmax stage with the buffer's full flag.

Softmax stage. A stage of the post-processor beside its lanes, holding per lane ``m``,
``l`` and a poison flag for the query block. It drains a full score buffer once, entry
by entry and row by row (key order ``j0, j0+1, ..``), one row of ``L`` scores per cycle,
``4*ceil(nk/4)`` rows; for each it computes ``p`` (Numerics) and writes the BF16 ``p`` of
every lane (``+0`` for masked positions and lanes ``>= np``) through the post-processor's
transpose buffer and write port to the P buffer, pixel-major. At the block's start it
has ``m_new`` (from ``smax``) and ``alpha``; after the last row it has the new ``l``. A
drain of a score buffer is done when every P write of it has been accepted.

Rescale. Before the output job of every computed block but the first of its query block,
the scheduler issues one rescale group per O entry (``d/4`` groups, one per cycle, in
entry order, carrying no products); the accumulator's update path replaces each of the
four rows of the entry by ``fmul(alpha_p, O)`` per lane ``p`` (one binary32 multiplier per
lane and row in the update path, ``alpha`` handed to the accumulator by the softmax
stage with the block). The first output group of an entry comes at least ``d/4 >= 8``
cycles after its rescale group, so the spacing rule of the BF16 path holds; forwarding
serves the read-after-write as for any update.

Output drain. After the last computed block's output job, the post-processor drains the
O region (``d`` rows, one per cycle, dimension order), forms ``a = fmul(O, r_p)`` with
``r_p`` the lane's reciprocal of ``l`` and passes ``a`` as the accumulator value of
channel ``t`` through the output path of BF16 operands (data formats and numerics
chapters) to ``O(h, i0 + p, t)`` for lanes ``p < np``.

Schedule and overlap. The array runs the jobs in the order ``S0, S1, PV0, S2, PV1, ..,
S(N-1), PV(N-2), PV(N-1)`` for the ``N`` computed blocks of a query block: the scores of
block ``n+1`` are computed while block ``n`` drains through the softmax stage, and the
output job of block ``n`` follows the scores of block ``n+1``. The softmax drain of block
``n`` runs only while the array computes scores (its bank is not the one the score job
updates) and never beside an output job or a rescale (which update both banks). With one
query block's work finished, the next query block's (or head's) first score job starts
when the output drain has read the O region.

Barriers. In addition to the window and job barriers of the compute dataflow:

* a score job into score buffer ``b`` starts after the softmax drain of the block two
  before it (same buffer) is done;
* a softmax drain starts when its score buffer is full (the last ``smax`` write) and no
  output job or rescale of the command is in the update path;
* a softmax drain writes P buffer ``b`` only after the last window fill of the output job
  two blocks before it (same buffer) has completed;
* the rescale and the output job of block ``n`` start after its softmax drain is done
  (every P write accepted: the window reads what was written, interface chapter's
  write-visibility rule), so alpha is known and the P buffer is complete;
* the output drain starts after the last output job's last update is written;
* the next query block's first score job waits for the output drain's last read of the O
  region, and clears the valid bits of the O region and score buffer 0.

Completion. The command completes when the output drain of its last query block has
written every output and every write has been accepted; it writes one completion record
as a compute command does. ``nz_macs`` counts the slot issues of score and output jobs
times ``NUM_LANES`` (rescale groups count none); ``poison_count`` counts the poisoned
64-bit lanes of the O writes (P buffer writes are not counted).

Errors and abort. As for a compute command (errors chapter): a descriptor check aborts
before any read; an uncorrectable scratchpad word read by the window or the plain-matrix
source, an uncorrectable accumulator word, a data-FIFO parity error on a data field are
data errors (poison and continue unless ``ERR_POLICY`` says abort); a control-field
parity error, a plain-matrix bounds failure (class FORMAT, check POISON or a bound) or a
software abort aborts. An abort stops the loop nest, flushes the jobs, the softmax stage
and the banks, waits for every outstanding response and writes the record; O rows of
query blocks already drained stay written, others are not written, the P buffer is
undefined.

Poison. A poisoned Q, K or V value poisons the products it enters; a score word is
poisoned when a product added into it is (or it was read uncorrectable). An unmasked
poisoned score poisons its lane's ``m`` (and so ``alpha``), every later ``p`` and ``l`` of
the lane in the query block and its outputs; a poisoned P value read by the window (an
uncorrectable P buffer word) or a poisoned V value poisons the O words it is added into,
and a poisoned alpha poisons the rescaled words. An output element is poisoned when its
O word, ``l`` or ``r`` is. Masked scores are not used, so their poison is not propagated.
Poison in Q, K or V therefore reaches O, and the record counts it.

Sensor-hub. The same nest and regions with ``L = 4``, ``KSE = 8``, ``E = 32``: a score
or output group is one quad issued over four cycles (compute dataflow chapter,
Sensor-hub timing), 4 BF16 MACs per cycle. Because ``BK`` and the arithmetic order do not
depend on ``L`` or ``KSE`` (Numerics), both configurations produce the same bits for
every output (with finite V; a non-finite V element of a masked key can reach O only in
a block that is computed, which depends on ``L``).

Cycle budget (Vision-inference)
-------------------------------

Case: BF16, one head, ``Lq = Lk = 512``, ``d = 64``, not causal. Useful MACs ``2 * Lq *
Lk * d = 33,554,432``, that is 262,144 cycles at 128 MACs per cycle; 70% needs at most
**374,491** cycles for the command. Per computed key block (``BK = 64``, ``L = 16``):

* score job: 16 block rows x 2 K-slices x 8 tiles x 2 groups = 512 cycles of full
  groups (two quads of different rows, 128 MACs per cycle);
* output job: 16 block rows x 2 K-slices x 8 tiles x 2 groups = 512 cycles;
* rescale: 16 cycles;
* job switches on the array (score to output job and back, including the decoder's
  plain-matrix job start, which queues ahead): at most 64 cycles;
* softmax drain: 64 rows plus its pipeline, at most 192 cycles, hidden under the next
  score job (512 cycles).

Budget per block ``B <= 1,104`` cycles. Per query block, the work that is not hidden:
the first score job's fill, the last softmax drain (it runs after the last-but-one
output job, since a drain never runs beside an output job, with the array idle), the
output drain (64 rows, the reciprocal and the output pipeline): ``Q <= 320`` cycles.
Total ``32 x (8 x 1,104 + 320) = 292,864`` cycles, 89.5% of 128 MACs per cycle, inside
the 374,491 of the target. The same budget applies per head with ``H > 1``.

Causal. With ``Lq = Lk``, query block ``k`` (queries ``16k .. 16k+15``) computes key
blocks ``0 .. floor((16k+15)/64)``: 1 block for ``k = 0..3``, 2 for ``4..7``, up to 8 for
``28..31``, 144 of the 256 blocks (56.25%). Its cycles are ``144 B + 32 Q`` against
``256 B + 32 Q``; that is at most 60% exactly when ``Q <= 0.75 B``, which the budget
gives (320 against 828), so causal takes at most 60% of the non-causal cycles (57.8%
with the budget figures). With ``BK = 128`` the causal share would be 80 of 128 blocks
(62.5%), above 60% whatever the overhead: this is why ``BK`` is 64.

These are budgets for the RTL, not measurements; the performance test that measures the
command is written with the units.

Numerics
--------

Hardware and the reference model agree bit for bit on every step below; steps are per
head, query block and lane unless said otherwise, and run in the order written.

Scale. ``c' = RNE32(c * L2E)``, ``L2E = 0xB8AA3B295C18 / 2^47`` (``log2 e`` rounded to
48 significant bits, ``log2 e - L2E`` below ``2^-48``): the exact product of ``c``'s
24-bit significand and the 48-bit constant, rounded once to 24 bits with round to
nearest even (a carry renormalizes), exponent ``exponent(c) + 0`` or ``+1``; a result at
or above ``2^128`` is ``+inf``. ``c`` is positive and normal (descriptor check 0x86), so
``c' > 0``. The softmax stage computes ``c'`` once per command at dispatch with a
multi-cycle shift-and-add multiplier, before the first drain.

Scores. ``S(j, i)``: the BF16 accumulation of the numerics chapter over ``d`` with
weights ``K(g, j, .)`` and activations ``Q(h, i, .)``: for tile column ``u = 0 .. d/4-1``
the quad sum ``fadd(fadd(b0, b1), fadd(b2, b3))``, ``bc = bmul(K(j, 4u+c), Q(i, 4u+c))``,
added with ``fadd`` in increasing ``u`` from ``+0``. Keys ``j >= Lk`` of the last block's
last entry have zero weights; lanes ``p >= np`` have zero activations; both are masked.

Masks. Position (key ``j``, query ``i``) is masked when ``j >= Lk``, or ``i >= Lq``, or
``causal`` and ``j > i + Lk - Lq`` (signed 18-bit compare).

Block maximum. ``smax_p`` = the maximum of the unmasked ``S(j, i0+p)`` of the block in
the total order that puts ``-0`` below ``+0``; NaN when any of them is NaN (canonical);
``-inf`` when none is unmasked. The order of the folds does not change the result.

Running maximum. ``mb = fmul(c', smax)``, ``m_new = max(m_old, mb)`` in the same order
(NaN when either is NaN), ``m_old = -inf`` at the query block's start. Because ``c' > 0``
and rounding is monotone, ``mb`` is the maximum of the ``x`` below, and an unmasked score
equal to the block maximum gives ``p = 1.0`` exactly when ``mb = m_new``.

Probabilities. Per drained position: masked: ``p = 0x0000`` (``+0``); otherwise ``x =
fmul(c', S)``, ``y = fadd(x, neg(m_new))`` and ``p = f2bf(exp2u(y))`` (BF16 bits, RNE).

Rescale factor. ``alpha = 1.0`` when ``m_old`` and ``m_new`` are both ``-inf``; otherwise
``alpha = exp2u(fadd(m_old, neg(m_new)))`` (``0`` when ``m_old = -inf``, ``1.0`` when they
are equal and finite).

Row sum. Four partial sums ``s_k``, ``k = 0..3``, start at ``+0``; drained row ``q`` of
the block (``q = 4e + r``, key ``j0 + q``) adds ``bf2f(p)`` into ``s_(q mod 4)`` with
``fadd``, in increasing ``q``; ``sb = fadd(fadd(s0, s1), fadd(s2, s3))``; then
``l = fadd(fmul(alpha, l), sb)`` (``l = +0`` at the query block's start). Four partials
let one row per cycle pass a pipelined adder of up to four cycles.

Output accumulator. For every computed block but the first of the query block, every
word of the O region first becomes ``fmul(alpha, O)``. Then, for tile column
``u = 0 .. ceil(nk/4)-1`` of the block in increasing order, ``O(t) = fadd(O(t),
fadd(fadd(b0, b1), fadd(b2, b3)))`` with ``bc = bmul(V(j0+4u+c, t), p(j0+4u+c))``
(V elements of keys ``>= Lk`` are zero), starting from ``+0`` in the first block. This is
the BF16 accumulation of the numerics chapter with the P buffer as activations.

Normalization. ``r = rcpu(l)`` per lane, ``a = fmul(O, r)`` per word, then the output path
of BF16 operands for channel ``t``: BF16 output ``y = f2bf(fmul(fadd(a, bias), scale))``
and the activation; INT8 output ``q = f2i(fmul(fadd(a, bias), scale))``, then steps 5 and 6
of the INT8 output path with ``v = 0``. ``a`` is ``O * (1/l)`` rounded once after the
reciprocal.

exp2 unit ``exp2u(y)``, binary32 in and out:

1. ``y`` is flushed (a subnormal reads as zero). NaN gives ``0x7FC00000``; ``y >= 128``
   (``+inf`` included) gives ``+inf``; ``y < -126`` (``-inf`` included) gives ``+0``.
2. ``Y = RNE(y * 2^24)``, a signed integer (exact for ``|y| >= 1``; ``|y| < 2^-25``
   gives ``Y = 0`` and the result ``1.0``).
3. ``n = Y >> 24`` (arithmetic, floor), ``F = Y mod 2^24`` (``Y & 0xFFFFFF``),
   ``i = F >> 18`` (6 bits), ``R = F & 0x3FFFF`` (18 bits; ``y = n + i/64 + R/2^24``).
4. Polynomial for ``2^(R/2^24)`` on ``[0, 2^-6)``, degree 2 (Taylor), all shifts floor:
   ``t1 = C1 + ((C2 * R) >> 24)``, ``t2 = (t1 * R) >> 26``, ``Qp = 2^30 + t2`` with
   ``C1 = RNE(ln 2 * 2^32) = 0xB17217F8`` and ``C2 = RNE((ln 2)^2/2 * 2^32) =
   0x3D7F7BFF``.
5. ``P = T[i] * Qp`` (exact, at most 62 bits), ``T`` the table below.
6. If ``P >= 2^61``: ``M = RNE(P / 2^38)``, ``n = n + 1``; else ``M = RNE(P / 2^37)``. If
   ``M = 2^24``: ``M = 2^23``, ``n = n + 1``.
7. Result ``{0, n + 127, M - 2^23}``; ``n > 127`` gives ``+inf`` (``n >= -126`` always).

``T[i] = RNE(2^(i/64) * 2^30)``, ``i = 0 .. 63`` (31-bit values; generated by
``dv/py/attn_tables.py``), row ``k`` holding ``i = 8k .. 8k+7``::

  40000000 40B268FA 4166C34C 421D1462 42D561B4 438FB0CB 444C0740 450A6ABB
  45CAE0F2 468D6FAE 47521CC6 4818EE22 48E1E9BA 49AD1598 4A7A77D4 4B4A169C
  4C1BF829 4CF022CA 4DC69CDD 4E9F6CD4 4F7A9930 50582888 51382182 521A8AD7
  52FF6B55 53E6C9DA 54D0AD5A 55BD1CDB 56AC1F75 579DBC57 5891FAC1 5988E209
  5A82799A 5B7EC8F2 5C7DD7A4 5D7FAD59 5E8451D0 5F8BCCDB 60962665 61A3666D
  62B39509 63C6BA64 64DCDEC3 65F60A7F 6712460B 683199ED 69540EC9 6A79AD56
  6BA27E65 6CCE8AE1 6DFDDBCC 6F307A41 70666F76 719FC4B9 72DC8374 741CB528
  75606374 76A7980F 77F25CCE 7940BB9E 7A92BE8B 7BE86FBA 7D41D96E 7E9F0606

In softmax use ``y <= 0`` (``x <= m_new``, ``m_old <= m_new``), so the argument range is
``[-126, 0]``, results in ``[2^-126, 1]``; arguments below ``-126`` underflow to ``+0``
(their weight is below ``2^-126`` of the maximum's). The unit is a 6-bit table, two
multipliers of 30 x 18 and 32 x 18 bits and one of 31 x 31 bits, pipelined.

exp2 error. For every binary32 ``y`` in ``[-126, 128)`` the relative error
``|exp2u(y) / 2^y - 1|`` is at most ``3.0e-7``: argument quantization ``ln 2 * 2^-25``
(2.1e-8), table rounding ``2^-31``, Taylor remainder ``(2^-6 ln 2)^3 / 6 * 2^(2^-6)``
(2.2e-7), the floor shifts (below ``2^-29``) and the final rounding ``2^-24`` (6.0e-8).

Reciprocal unit ``rcpu(l)``, binary32 in and out:

1. ``l`` is flushed. NaN gives ``0x7FC00000``; ``+-inf`` gives zero of its sign; a zero
   (a query with no unmasked key has ``l = +0``) gives ``+0`` by definition, so its
   outputs are the output path's value of ``a = fmul(O, +0)``.
2. ``l = (-1)^s * 2^(E-127) * M / 2^23`` with ``M = 2^23 + frac``. If ``frac = 0``: result
   ``{s, 254 - E, 0}`` exactly (``E = 254`` flushes to zero of sign ``s``).
3. Seed ``S = RT[frac >> 15]`` (the 8 leading fraction bits), ``RT`` below.
4. ``e0 = 2^47 - M * S`` (signed), ``e1 = e0 >> 16`` (arithmetic: ``e * 2^31`` with
   ``e = 1 - m*s``), ``g = 2^31 + e1``, ``h = (e1 * g) >> 31``,
   ``X = S * 2^8 + ((S * h) >> 23)``: ``X / 2^32 = s (1 + e + e^2)``, one second-order
   correction of the seed (all shifts floor).
5. If ``X >= 2^32``: ``N = RNE(X / 2^9)``, ``B = 254 - E``; else ``N = RNE(X / 2^8)``,
   ``B = 253 - E``. If ``N = 2^24``: ``N = 2^23``, ``B = B + 1``.
6. Result ``{s, B, N - 2^23}``; ``B < 1`` flushes to zero of sign ``s``.

``RT[k] = RNE(2^24 / (1 + (2k + 1)/512))``, ``k = 0 .. 255`` (24-bit values, generated by
``dv/py/attn_tables.py``), row ``r`` holding ``k = 8r .. 8r+7``::

  FF8040 FE823D FD8631 FC8C16 FB93E6 FA9D9D F9A934 F8B6A6
  F7C5EE F6D705 F5E9E8 F4FE91 F414FA F32D1F F246FB F16289
  F07FC4 EF9EA8 EEBF2F EDE156 ED0518 EC2A70 EB515A EA79D1
  E9A3D2 E8CF59 E7FC60 E72AE4 E65AE2 E58C54 E4BF38 E3F389
  E32943 E26063 E198E5 E0D2C6 E00E01 DF4A93 DE887A DDC7B0
  DD0834 DC4A01 DB8D14 DAD16A DA1700 D95DD3 D8A5DF D7EF21
  D73997 D6853D D5D210 D5200D D46F32 D3BF7C D310E7 D26371
  D1B717 D10BD7 D061AE CFB899 CF1095 CE69A0 CDC3B8 CD1ED9
  CC7B02 CBD830 CB3660 CA9590 C9F5BF C956E8 C8B90B C81C24
  C78032 C6E532 C64B22 C5B201 C519CB C4827F C3EC1A C3569B
  C2C1FF C22E45 C19B6A C1096D C0784B BFE803 BF5892 BEC9F8
  BE3C31 BDAF3C BD2318 BC97C2 BC0D39 BB837B BAFA86 BA7258
  B9EAF0 B9644D B8DE6C B8594B B7D4EA B75147 B6CE5F B64C32
  B5CABE B54A01 B4C9FA B44AA7 B3CC07 B34E19 B2D0DA B2544A
  B1D867 B15D2F B0E2A2 B068BE AFEF82 AF76EB AEFEFA AE87AB
  AE1100 AD9AF5 AD258A ACB0BD AC3C8D ABC8FA AB5601 AAE3A1
  AA71DA AA00AA A99010 A9200B A8B099 A841BA A7D36C A765AE
  A6F880 A68BDF A61FCC A5B445 A54948 A4DED5 A474EB A40B89
  A3A2AD A33A57 A2D286 A26B39 A2046E A19E25 A1385D A0D315
  A06E4C A00A01 9FA633 9F42E1 9EE00A 9E7DAE 9E1BCB 9DBA61
  9D596E 9CF8F3 9C98ED 9C395D 9BDA41 9B7B99 9B1D63 9ABF9F
  9A624D 9A056A 99A8F7 994CF3 98F15D 989634 983B77 97E126
  978740 972DC4 96D4B2 967C08 9623C7 95CBEC 957478 951D6A
  94C6C2 94707D 941A9D 93C51F 937005 931B4C 92C6F4 9272FC
  921F65 91CC2C 917953 9126D7 90D4B8 9082F7 903191 8FE087
  8F8FD8 8F3F83 8EEF87 8E9FE5 8E509C 8E01AA 8DB310 8D64CC
  8D16DF 8CC948 8C7C05 8C2F18 8BE27E 8B9638 8B4A45 8AFEA5
  8AB356 8A6859 8A1DAC 89D350 898944 893F88 88F61A 88ACFB
  88642A 881BA6 87D36F 878B84 8743E6 86FC93 86B58B 866ECD
  86285A 85E231 859C50 8556B9 85116A 84CC63 8487A3 84432A
  83FEF8 83BB0C 837766 833405 82F0E9 82AE12 826B7F 82292F
  81E723 81A559 8163D3 81228E 80E18B 80A0C9 806048 802008

Reciprocal error. For every normal ``l`` the relative error ``|rcpu(l) * l - 1|`` is at
most ``7.5e-8``: the seed's ``|e| <= 2^-9 + 2^-24`` (the interval midpoint's reciprocal,
rounded to 24 bits) leaves ``|e|^3 < 7.5e-9`` after the correction, the floor shifts add
below ``2^-29``, and the final rounding ``2^-24`` (6.0e-8). Powers of two are exact, so a
query whose only unmasked key has ``p = 1`` gets ``r = 1`` and its V row exactly.

Special values. NaN or infinite scores (from infinite or NaN operands) give NaN through
``m`` and then every output of the lane; a masked position never contributes its score;
its ``p = +0`` still multiplies its V element (a non-finite V element there gives NaN).
Overflow of ``c' * S`` gives infinities by the binary32 rules.

Error bound. Let ``O(i, t)`` be exact softmax attention of the same BF16 Q, K, V values
and binary32 ``c`` (real arithmetic), ``A_i = c * log2(e) * max_j sum_t |Q(i,t) K(j,t)|``
over the unmasked keys ``j`` of query ``i``, ``V_it = max_j |V(j, t)|`` over them,
``NB = ceil(Lk/BK)``, ``u = 2^-24``, ``gamma_n = n u / (1 - n u)``. For BF16 output with
``bias = 0``, ``scale = 1`` and no activation, every output ``y`` of a query with an
unmasked key satisfies

``|y - O(i, t)| <= 2^-9 |O(i, t)| + (1 + 2^-9) * V_it * E_i``, with

``E_i = 2 rho_i / (1 - rho_i) + 1.01 (gamma_(Lk/4 + NB + 3) + gamma_(2 NB + BK/16 + 2) +
7.5e-8 + u) + 2^-100``,

``rho_i = 1.01 (2^-9 + (NB + 1) * 3.0e-7 + 0.7 * 1.01 (d/4 + 9) u A_i)``.

Derivation. Each key's weight as the hardware applies it (its BF16 ``p`` times the
``alpha`` factors of the later blocks, the same factors on ``l`` and on ``O``) is a common
factor times the exact weight ``w_j`` times ``(1 + rho_j)``: the BF16 rounding of ``p``
(``2^-9``), the exp2 error of ``p`` and of each ``alpha`` (``3.0e-7`` each, at most ``NB +
1`` of them) and ``2^D`` with ``D`` the error of the exponent. ``D`` collects the score
error (the ``d/4 + 2`` roundings of the quad sums and the accumulation,
``gamma_(d/4+2) sum_t |Q K|``), the roundings of ``c'`` and ``fmul`` (``2u`` relative), of
``y = x - m`` and of the ``alpha`` arguments (the maxima increase, so these add at most
``4u A_i``); ``ln 2 < 0.7`` turns it into a relative error. Common factors cancel between
``O`` and ``l``, so with all weights non-negative the normalized sum is off by
``|sum_j w_j rho_j (V_j - O)| / (1 - rho) <= 2 rho V_it / (1 - rho)``. The binary32
accumulations add at most ``gamma_n`` of the sum of magnitudes: ``O`` over ``Lk/4`` quad
additions, 2 levels of the quad tree and ``NB`` rescales, ``l`` over ``BK/16`` partial
additions, 2 combining, and one ``fmul`` and one ``fadd`` per block; then the reciprocal
(``7.5e-8``), the final ``fmul`` (``u``) and the BF16 output rounding (``2^-9 |y|``).
Keys whose ``p`` underflows (weight below ``2^-126`` of the maximum) contribute below
``2^-100 V_it``. For unit-range operands (``A_i`` a few tens) the bound is about
``2^-9 |O| + 0.004 V_it``: half a BF16 ulp of the output plus about one BF16 ulp of the
largest V element. A query with no unmasked key outputs the output path's value of
``+0`` (``+0`` for BF16 output with ``bias = 0``). For INT8 output the same bound holds for
``fmul(fadd(a, bias), scale)`` before ``f2i`` with ``2^-9 |O|`` replaced by ``u |O|``, and
``f2i`` adds half a unit.

Reference implementation
------------------------

``dv/py/attn_ref.py`` implements this chapter's algorithm with numpy float32 (the flush
and canonical NaN rules added) and ml_dtypes bfloat16, the exp2 and reciprocal units as
the integer steps above and the tables from ``dv/py/attn_tables.py``; it does not model
poison or the PWL activation. ``python3 dv/py/attn_ref.py --check`` runs the exp2 unit
over every binary32 input in ``[-126, 128)`` and the reciprocal over every significand
against float64, checks their special cases, and runs small cases (``Lq != Lk``, every
``d``, grouped heads, causal and not, a key length shorter than the K tensor with NaN in
the rows beyond it, large-magnitude scores, queries with one unmasked key or none) against
float64 numpy softmax attention of the same BF16 operands, with ``L = 16`` and ``L = 4``
(the bits must agree), and fails (exit status 1) when a bound above is exceeded or a case
cannot run. The transaction-level reference model implements the same algorithm for the
SystemVerilog environment once the units exist; this script is its independent check.

Unit changes
------------

Not built yet; each unit chapter takes its part when it is:

* command processor: opcode 0x04, the checks above, the attention loop nest and its
  barriers, the layer fields;
* weight stream decoder: plain-matrix mode (plain and transposed), bounds checks;
* bitmap scheduler: rescale groups, the ``smax`` mark on the score job's last K-slice;
* activation window: fills from the P buffer and from Q with the pitches above (no new
  addressing: a 1 x ``np`` image with pixel pitch and ``d`` or ``4*ceil(nk/4)`` channels);
* accumulator: the region layout and valid-bit clears, the rescale multipliers, the
  masked maximum unit on the update path, the drain/update bank rule;
* post-processor: the softmax stage (``c'``, ``m``, ``l``, ``alpha``, exp2 and reciprocal
  units), P writes through the transpose buffer, the output drain with ``fmul(O, r)``.
