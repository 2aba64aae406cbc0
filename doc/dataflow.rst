Compute dataflow
================

Loop nest
---------

The command processor expands a compute command into window fills, weight jobs and
post-processor jobs. With ``L = NUM_LANES``, ``KS = WIN_CH/4`` tile columns per K-slice
(16 Vision-inference, 4 Sensor-hub), ``E`` accumulator entries per bank (128 / 32),
``P = out_h*out_w`` output pixels in raster order::

  for pass q = 0 .. ceil(BR/E)-1          (block rows q*E .. min(BR, (q+1)*E)-1)
    for pixel group g = 0 .. ceil(P/L)-1  (pixels g*L .. min(P, (g+1)*L)-1)
      bank = running pixel-group count mod 2; wait until that bank is drained
      for K-slice s = 0 .. ceil(KC/KS)-1  (tile columns s*KS .. s*KS+KS-1)
        window buffer = running slice count mod 2
        push window fill {buffer, first pixel (oy0, ox0), npix, first K element}
        push weight job  {pg_first = (s == 0), pg_last = (s == last), kc0 = s*KS,
                          pass entries, block-row range, buffer, bank}
      push post-processor job {bank, first pixel, npix, entries, first channel}

Depthwise: a K-slice that lies inside one tap covers channels ``ci0 .. ci0+WIN_CH-1``;
its weight job streams only the block rows of those channels. Otherwise all block rows
of the pass are streamed (a block row with no tile in the slice costs no read).

INT4 weights (``wt_int4``). The nest above runs with two changes (architecture, section
12.1):

* K-slice: ``KS = min(G/4, WIN_CH/4)`` tile columns with INT8 activations and
  ``min(G/4, WIN_CH/8)`` with BF16 activations (``layer.ks_cols``), so a K-slice never
  spans two weight groups (every ``KS`` divides ``G/4``; K-slice ``s`` lies in group
  ``floor(s*KS*4/G)``). The window fill of a narrower K-slice is unchanged (it fills the
  buffer; the decoder delivers only the tiles of the K-slice).
* Pass: an accumulator holds two words (the group partial and the running sum), so a
  pass covers ``E/2`` block rows (64 Vision-inference, 16 Sensor-hub) and a post-processor
  job drains ``nent <= E/2`` entries.

Each weight job carries ``gend`` (its K-slice is the last of its weight group: ``(s+1)*KS*4``
a multiple of ``G``, or ``s`` the last K-slice) and ``grp`` (the group index). A depthwise
``gend`` job streams the union of the block-row ranges of its group's K-slices, so every
block row that updated a partial in the group sees the group end (a block row of the
union without a tile in the K-slice costs one marker cycle, below).

Barriers
--------

* Window buffers: the activation window starts a fill only into a free buffer, sets
  ``o_win_full[b]`` when the fill is complete, and frees the buffer when the group
  marked ``job_last`` for that buffer passes its select stage. The bitmap scheduler
  issues a group only when ``i_win_full`` of its buffer is set.
* Accumulator banks: a bank is allocated (valid bits cleared) when it is released by
  the post-processor. The accumulator sets ``o_bank_full[b]`` when the update of the
  group marked ``pg_last`` is written; the post-processor drains a bank only while it is
  full, then pulses ``o_bank_release``. The command processor starts a pixel group on a
  bank only after the post-processor job of the previous group on that bank is done.

Band streaming
--------------

A compute command with ``ext_io`` (data formats chapter) runs the loop nest above band
by band: its input is loaded from external memory into two input buffers and its
output is stored from two output buffers, so that the load of band ``n+1``, the compute
of band ``n`` and the store of band ``n-1`` run at the same time. The words below use
``R = band_rows``, ``S = stride``, ``e`` the element size, ``IB[i]`` and ``OB[i]`` the
buffer bases (``IB[0] = 256*in_buf``, ``IB[1] = IB[0] + 256*in_buf_size``, likewise
``OB``) and ``in_span = (R-1)*S + dil*(kh-1) + 1``.

Bands. Band ``n`` (``n = 0, 1, ..``) covers output rows ``y0 = n*R`` up to
``y0 + rows - 1`` with ``rows = min(R, out_h - y0)``, that is output pixels
``y0*out_w .. (y0+rows)*out_w - 1`` in raster order; the last band is the one that
reaches ``out_h``. It uses buffers ``b = n mod 2``. Its input rows are
``r0 = max(0, y0*S - pad_top)`` up to ``r1 - 1`` with
``r1 = min(in_h, y0*S - pad_top + in_span)``: every input row its windows touch
(rows between dilated taps included), the halo rows shared with the previous band
loaded again. When ``r1 <= r0`` (a band whose windows lie in the padding) nothing is
loaded.

Stages, each working on the bands in order, one band at a time:

* Load of band ``n``: waits until ``IB[b]`` is empty, then issues one DMA load task
  (load channels, external to scratchpad): ``ext_addr = ext_in + r0*in_row_pitch``,
  ``spm_addr = IB[b]``, ``row_bytes = in_w*in_pix_pitch``, ``rows = r1 - r0``,
  ``planes = 1``, both row strides ``in_row_pitch``, both plane strides 0. At the task's done ``IB[b]`` is
  full (at once when nothing is loaded).
* Compute of band ``n``: waits until ``IB[b]`` is full and ``OB[b]`` is empty, then runs
  the passes, pixel groups and K-slices of the loop nest over the band's pixels only
  (pixel groups never span two bands). Its window fills carry the input base
  ``IB[b] - r0*in_row_pitch`` and its post-processor jobs the output base
  ``OB[b] - y0*out_row_pitch`` (both wrap at the scratchpad address width), so input
  row ``y`` is read at ``IB[b] + (y-r0)*in_row_pitch`` and output row ``y`` is written at
  ``OB[b] + (y-y0)*out_row_pitch``; padding is decided on the layer's coordinates as for
  a resident command. The compute of band ``n+1`` may start as soon as the jobs of band
  ``n`` are handed out; the bank barrier still orders the pixel groups. When every
  post-processor job of band ``n`` is done, ``IB[b]`` is empty and ``OB[b]`` is full.
* Store of band ``n``: waits until ``OB[b]`` is full, then issues one DMA store task
  (store channel): ``spm_addr = OB[b]``, ``ext_addr = ext_out + y0*out_row_pitch``,
  ``row_bytes = out_w*out_pix_pitch``, ``rows``, ``planes = 1``, both row strides
  ``out_row_pitch``, both plane strides 0. At the task's done (every B response received) ``OB[b]`` is empty.

Both buffers start empty. A load task and a store task run at the same time on the DMA
engine (its load and store task ports); they compete with the compute streams for
scratchpad banks through the bank arbiters and their starvation counters. Only the
post-processor writes an output buffer and only the band's DMA store reads it; only
the band's DMA load writes an input buffer and only the window fills read it, so the
barriers above are the only ordering needed (the interface chapter's write-visibility
rule: a task or job is done only after its last write was accepted).

Barrier waits. In every cycle of a band-streaming command, each stage that has a band
left and is not busy with one counts as waiting when its condition is false: the load
stage on an input buffer that is not empty (``PERF_BAR_LOAD``), the compute stage, once
the loop nest can take the next band, on an input buffer that is not full
(``PERF_BAR_IN``) or else on an output buffer that is not empty (``PERF_BAR_OUT``), the
store stage on an output buffer that is not full (``PERF_BAR_STORE``). The levels are
registered, so each waiting cycle is counted one cycle after it.

Completion and errors. The command completes when the store of its last band is done;
only then is its record written. Band tasks report errors as DMA commands do: a read
SLVERR/DECERR or RPOISON poisons the loaded lanes (data error: the command continues
and completes POISONED unless ``ERR_POLICY`` says abort), a write SLVERR/DECERR or a
watchdog TIMEOUT aborts. The record's ``poison_count`` counts the poisoned lanes the
post-processor wrote, as for a resident command (the band tasks' own counts are not
added). An abort (any abortable error, or software abort) stops issuing bands and
tasks, flushes the compute pipeline, holds the DMA abort until both task ports have
drained every outstanding read and write, and then writes the record with its error
class; the next command starts with empty buffers.

A resident compute command (``ext_io = 0``) is one band of every output pixel with
bases ``in_base`` and ``out_base`` and no load or store.

Command overlap
---------------

Commands start in ring order, and without overlap a command starts only after the
previous command's record has been taken. A resident compute command B (opcode compute,
``ext_io = 0``, not pool) with ``wait_prev = 0`` (data formats chapter, Command overlap)
that follows a resident compute command A starts while A's last accumulator banks drain
through the post-processor; INT8 and BF16 commands overlap in either order. DMA, pool and
band-streaming commands, and compute commands with ``wait_prev = 1``, start only after
the previous record, as before.

Switch. A's front work is done when the loop nest has handed out every window fill and
weight job of A (its post-processor jobs are pushed and wait) and the decoder, the
window, the bitmap scheduler (whose delay lines cover the MAC array) and the
accumulator's update path, with its error report queue, are idle; A has no abort
pending. After two such cycles (so every report of the front units about A has been
classified) and with B checked and waiting, B is dispatched: the front units' layer
becomes B's, the loop nest takes B's band at once, and A becomes the back command. The
post-processor keeps its own layer register, which stays A's. At most two commands are
in flight.

Banks. The bank alternation and the bank barrier run on across the switch: B's first
pixel group uses the bank of A's last group but one and waits, as within a command,
until that group's post-processor job is done; its second group waits for A's last job.
The update pipeline holds one operand type at a time, since B's first group reaches the
accumulator only after A's groups have left it.

Post-processor order. The post-processor serves jobs in ring order: B's post-processor
jobs stay in the loop nest's job queue until A's record has been handed over. Then the
post-processor's layer becomes B's (the post-processor is idle, so the table of a PWL
layer is loaded by B's first job as for any command). B therefore writes nothing while
A is in flight.

Records. A's record is handed over when the done pulse of A's last post-processor job
has come, the post-processor is idle with every write reported, and two more cycles have
passed without an event of A; B's record follows after B's own completion. Each record
carries its own counts: ``cycles`` from the command's dispatch to its hand-over (the two
commands' counts overlap), ``nz_macs`` of the command's own slot groups (A's all come
before the switch), ``poison_count`` of the lanes the post-processor wrote for the
command (while A is in flight every write is A's).

Errors. While A is the back command, a unit report is A's when it comes from the
post-processor (``ERRI_VPP``), from the accumulator's drain path (``o_err_drain``), from
the scratchpad with a post-processor port in its port field, or when a post-processor job
of A fails its job FIFO parity check; every other report is B's. A command-class or
policy-selected data error then acts as follows:

* A aborts (B has written nothing): both commands are flushed, the DMA abort and drain
  run as for any abort, and A's record (ABORTED, its first error) is handed over. B
  then runs again from its descriptor fields, which the command processor still holds:
  its cycle, MAC and poison counts restart, its captured first error and data-error flag
  are kept. If B has an abort of its own pending at that point, B is not run again: its
  record (ABORTED, its first error) follows A's.
* B aborts while A drains: B's abort waits. The loop nest pushes no new work of B and
  B's post-processor jobs stay held; A needs only the post-processor and the
  accumulator's drain path, which B cannot hold up, so A completes exactly and its
  record is handed over; then B's flush, drain and ABORTED record follow.
* Software abort with both commands in flight: both are aborted, and both records say
  ABORTED with ``ERR_SW_ABORT``, in ring order.
* Data errors without their ``ERR_POLICY`` bit poison and continue, counted for the
  command the report belongs to.
* ``CTRL.STOP_ON_ERR``: the queue stops after an ABORTED record; a B that is to run
  again waits in the command processor until resume, and a B aborted on its own still
  gets its record before the queue stops.
* A fatal error stops both commands (no record is written for either); reset loses both,
  as it loses every queued command.

Timing. The MAC array idles from A's last slot group to B's first. B's first pixel group
uses the bank of A's last group but one, so its first weight job leaves only when the
post-processor job of that group is done (the bank barrier; with the post-processor
slower than the MAC array this is after A's last group). B's base table is not loaded
then: while A runs its last pass, the command processor announces B to the weight stream
decoder (B is checked, will run next and may overlap A), and the decoder loads B's first
base table into the spare half of its tables beside A's walk, on the metadata-port cycles
A's segments leave free (decoder chapter, Cursor scheme). B's first weight job then finds
the table and swaps it in, so it follows the barrier by the latency of a job without a
load. The front units are free of A before the barrier releases B's first weight job, so
their one layer register is not what delays B. The figures are in the command processor
chapter (Command overlap).

Slot grouping (INT8)
--------------------

A segment is the stream of non-zeros of one block row within one K-slice: its tiles in
column order, each tile's non-zeros in bitmap order. A slot group takes the next
``NUM_SLOTS`` non-zeros of the segment; it closes when it is full or the segment ends,
so a tile may be split across two groups and groups never mix segments. Grouping is a
function of the weight image and the loop nest alone. Slot ``s`` of a group carries:

* the weight value,
* the row tag ``r`` (0..3: output channel ``4*b + r`` of block row ``b``),
* the window column ``4*(tile column - kc0) + c``.

A segment without non-zeros produces no group. When the job's last segment is empty,
a group with no valid slot (a marker group) carries the job's end markers.

Slot grouping (BF16)
--------------------

The rule below is the one of "Rialto-NPU architecture" (the block-level decisions),
section 5; with the numerics chapter it fixes the order of every BF16 addition.

A window buffer holds ``WIN_CH`` bytes per pixel, that is ``WIN_CH/2`` BF16 K
elements, so a BF16 K-slice is ``WIN_CH/8`` tile columns (8 Vision-inference, 2
Sensor-hub); the loop nest above is unchanged with that ``KS``. Segments are as for
INT8: the tiles of one block row within one K-slice, in column order.

* Quad: one non-empty row ``r`` of a tile of the segment, with up to four non-zeros in
  fixed column positions ``c = 0..3`` (position ``c`` present when pattern bit
  ``15 - (4r + c)`` is set); absent positions are idle. Quads follow stream order:
  tile after tile, rows in increasing ``r`` within a tile.
* BF16 slots (Vision-inference): four cells of a lane form one BF16 MAC, so the 32
  slots become 8 BF16 slots (slot ``j`` uses the cells of INT8 slots ``4j .. 4j+3``),
  used as two quads: quad ``q`` of the group (0 the earlier in stream order) occupies
  BF16 slots ``4q .. 4q+3``, column position ``c`` in slot ``4q + c``.
* Group: a group takes the next quad of the segment, and the quad after it only when
  that quad belongs to the same segment (same block row and K-slice) and has a
  different row ``r``. Otherwise the group closes with one quad. So a group holds one
  or two quads, never two of the same row, and never mixes segments.
* Each present position carries its BF16 value, the row tag ``r`` of its quad and the
  window column ``4*(tile column - kc0) + c`` (in BF16 elements).
* Sensor-hub runs one BF16 slot per lane (its four cells): a group is one quad, and a
  quad takes as many cycles as it has non-zeros.
* A segment without non-zeros produces no group; an empty last segment of a job
  produces a marker group, as for INT8.

Additions (numerics chapter, BF16). Per pixel lane, quad ``q`` with products
``p_c = w(r, c) * x(column of c)`` (exact) gives one quad sum ``(p0 + p1) + (p2 + p3)``
over its column positions: an absent position passes the other operand through
unchanged, a quad of one non-zero is that product rounded to binary32, and each ``+`` is
a binary32 addition with round to nearest even (subnormals flushed to zero, NaN results
canonical). Sensor-hub forms the same sum over the quad's cycles. The accumulator
adds the quad sums of an entry in stream order, one binary32 RNE add each, starting
from +0.0.

Because the two quads of a group have different rows, an accumulator (entry, row
``r``, lane ``p``) receives at most one quad sum per group, and its additions follow the
column order of the block row's tiles that have a non-empty row ``r``. The grouping
decides which quads share a cycle and where the spacing below applies; both
configurations give the same bits.

Cell mapping. BF16 slot ``j`` (0..7 Vision-inference, 0 Sensor-hub) is carried on the
INT8 slot signals of index ``4j`` (the interfaces chapter lists them): its weight in
``o_mac_wt[4j][15:0]``, its validity in ``o_mac_slot_valid[4j]`` and
``o_acc_slot_valid[4j]``, its window column (in BF16 elements) in ``o_sel_kcol[4j]``,
its row tag in ``o_acc_row[4j]``, its activation in ``o_act[4j][p]`` (low byte) and
``o_act[4j+1][p]`` (high byte) with the poison in ``o_act_poison[4j][p]``, and its
binary32 product in ``o_prod[4j][p]`` with ``o_prod_poison[4j][p]``. Signals of the
other three indices of the slot are zero. Vision-inference quad ``q`` of a group holds
column position ``c`` in BF16 slot ``4q + c``, that is INT8 slot index ``16q + 4c``.

Sensor-hub timing. A group is one quad, issued as one product per cycle in column
order; each cycle carries ``grp.bpos = c`` and ``grp.qlast`` on the quad's last
product; only the last cycle of a group carries the group's ``job_last`` and
``pg_last``. The reduction holds the products of the quad until ``qlast`` and forms the
same sum as Vision-inference.

FP32 spacing. The FP32 accumulate adder has a two-cycle latency. The reduction hands a
quad sum to the accumulator at a fixed latency after the group's issue cycle
(Vision-inference) or after the cycle of its ``qlast`` product (Sensor-hub), whatever
the quad's pattern. The scheduler never lets two quad sums of the same accumulator
(bank, entry, row) reach the accumulator in consecutive cycles: it delays the later
group (Sensor-hub: the later quad's last product) by one cycle. Forwarding covers every
other read-after-write, also across a run of absent tiles. No quad sum is dropped or
reordered. INT8 groups are never spaced.

Slot grouping (FP8)
-------------------

The rule follows "Rialto-NPU architecture" (the block-level decisions), section 12.2: two
FP8 MACs per four cells, twice the BF16 rate, with the BF16 order of additions. FP8
operands are one byte, so a K-slice is ``WIN_CH/4`` tile columns (16 Vision-inference, 4
Sensor-hub), as for INT8; segments are those of INT8.

* Quads are those of BF16: one non-empty row ``r`` of a tile, column positions
  ``c = 0..3``, in stream order.
* FP8 slots (Vision-inference): the 32 cells of a lane form 16 FP8 MACs, FP8 slot ``j``
  on the cells of INT8 slot indices ``2j`` and ``2j+1``, used as four quads: quad ``q`` of
  the group (0 the earliest in stream order) occupies FP8 slots ``4q .. 4q+3``, column
  position ``c`` in FP8 slot ``4q + c``, that is INT8 slot index ``8q + 2c``.
* Group: a group takes the next quad of the segment, then each following quad of the
  same segment while it has a row different from every quad already in the group, up to
  four quads. So a group holds one to four quads, never two of the same row, and never
  mixes segments; a dense tile is one group.
* Each present position carries its FP8 byte, the row tag ``r`` of its quad and the
  window column ``4*(tile column - kc0) + c`` (in bytes, as for INT8).
* Sensor-hub runs two FP8 slots per lane (FP8 slot ``k`` on the cells of INT8 slot
  indices ``2k`` and ``2k+1``): a group is one quad, issued as its halves in order, half
  ``h`` (positions ``2h`` and ``2h+1``, position ``2h+k`` in FP8 slot ``k``) in one cycle
  when it has a non-zero; a half without non-zeros takes no cycle. Each cycle carries
  ``grp.bpos = 2h`` and ``grp.qlast`` on the quad's last half; only the last cycle of a
  group carries its ``job_last`` and ``pg_last``.
* A segment without non-zeros produces no group; an empty last segment of a job
  produces a marker group, as for INT8.

Additions. Exactly those of BF16 (numerics chapter, FP8): per pixel lane and quad,
``(p0 + p1) + (p2 + p3)`` with ``p_c = fmul8(w(r, c), x(column of c))``, an absent position
passing the other operand, then one binary32 RNE add per quad sum in stream order from
+0.0. Sensor-hub forms ``p_{2h} + p_{2h+1}`` in the cycle of half ``h`` and the quad sum at
``qlast`` (a quad with one half present has that half's sum as its quad sum). Both
configurations give the same bits.

Cell mapping. FP8 slot ``j`` is carried on the INT8 slot signals of index ``2j``: its
weight in ``o_mac_wt[2j][7:0]``, its validity in ``o_mac_slot_valid[2j]`` and
``o_acc_slot_valid[2j]``, its window column in ``o_sel_kcol[2j]``, its row tag in
``o_acc_row[2j]``, its activation byte in ``o_act[2j][p]`` with the poison in
``o_act_poison[2j][p]``, and its binary32 product in ``o_prod[2j][p]`` with
``o_prod_poison[2j][p]``. Signals of the odd indices are zero. The group's ``grp.fp8`` is
set with ``grp.dtype = DT_INT8``, and ``grp.act_e5m2`` and ``grp.wt_e5m2`` give the
operand formats.

FP32 spacing and order. The spacing rule of BF16 applies to FP8 quad sums unchanged:
two quad sums of the same accumulator (bank, entry, row) never reach the accumulator in
consecutive cycles. Because a dense FP8 group covers all four rows of its entry, the
scheduler may issue the groups of different segments of one job interleaved (each
segment's groups in their order, the job's end markers on its last group) so that
consecutive groups go to different entries; an accumulator's additions, and so the
results, do not depend on the interleaving.

Weight groups (INT4)
--------------------

Segments, slot groups and their order are those of INT8 (W4A8) or BF16 (W4A16) above; the
values are the nibbles of the image, sign-extended to INT8 or converted exactly to BF16 by
the bitmap scheduler before the slots.

* Group end. In a ``gend`` job, the last tile of every block row's segment carries
  ``seg_last`` and ``gend``. A block row of the job's range with no tile in the K-slice
  gets a null tile (count 0, ``seg_last``, ``gend``), so every block row of the range
  closes the group. The slot group that closes a ``gend`` segment carries ``grp.gend``;
  a null tile gives a group without valid slots that carries ``grp.gend`` (and the job's
  end markers when it is the job's last), and unlike a marker group it folds the entry.
* Scales. For every tile with ``seg_last && gend`` the decoder reads the block row's
  scale record for ``grp`` (data formats chapter, Scale table) through its metadata port
  and hands it to the scheduler on the scale channel (``wsc_t``), in tile order, before
  or with that tile. The scheduler puts the record on the group that closes the segment
  (``grp.scale``, ``grp.sc_poison``); it travels the delay stages with the row tags to
  the accumulator. Nothing else reads scales.
* Accumulator words. An INT4 entry (block row ``b`` of the pass) holds, per row and lane,
  the group partial and the running sum: logical entry ``e`` keeps its partials in
  physical entry ``e`` and its sums in physical entry ``e + E/2`` of its bank, and a group
  reads and writes both in the cycle of one update (the RAM of each row is split so the two
  halves have their own ports). Every group adds its row sums or quad sums into the
  partials by the INT8 or BF16 rules; a ``gend`` group then folds every present partial of
  the entry (numerics chapter, INT4 weights: ``t = smul(P, s)``, ``A = fadd(A, t)``, the
  partial emptied), its own products included. A bank drains the sums (``+0.0`` where no
  group folded).
* Spacing. The scheduler issues no group of a (bank, entry) in the cycle after a ``gend``
  group of the same (bank, entry) (the fold empties every row of the entry); the FP32
  spacing below also applies to the partials of W4A16. So two ``gend`` groups of an entry
  are at least two cycles apart, and the accumulator forwards both words at every other
  distance. No product, partial or fold is dropped or reordered.
* Poison and errors: SECDED and poison cover both words; an uncorrectable word read for
  an update poisons that word's result as for every accumulator word; a poisoned scale
  record poisons the sums it is folded into.

Pipeline timing
---------------

Cycle ``t0`` is the bitmap scheduler's issue of a group. The activation window's select
stage registers the selected activations at ``t0 + AWIN_SEL_LAT``; the MAC array takes
``MAC_LAT`` stages; the bitmap scheduler's delay lines present the weights to the array
at ``t0 + AWIN_SEL_LAT`` and the row tags and group information to the accumulator at
``t0 + AWIN_SEL_LAT + MAC_LAT``, aligned with the products (the reference's M-dly and
A-dly delay stages, chapter 7.10.5 of "Acceleration of Engineering & Scientific
Applications using Trivial Operand Processing"). Nothing downstream of the issue stage
stalls: the accumulator accepts one group every cycle in INT8 and BF16 mode. The BF16
quad reduction is deeper than the INT8 reduction network; the accumulator keeps the row
tags and group information in its own delay line for the difference.

Accumulator entries
-------------------

An entry holds ``4 x L`` accumulators: rows 0..3 of one block row for the ``L`` pixels
of one pixel group. Entry ``e`` of a bank is block row ``q*E + e`` of the pass. Each
word is ``{check[6:0], poison, data[31:0]}``. A per-entry valid bit, cleared for the
whole bank at allocation, makes the first update add to zero; an entry never updated
drains as zero.

Reduction: for pixel lane ``p`` and row ``r`` the group's contribution is the sum of the
products of slots with row tag ``r`` (INT32, wrapping). An entry may be updated in
consecutive cycles; forwarding makes every update see the previous one.

Poison
------

A 64-bit scratchpad lane marked poisoned poisons every activation byte taken from it
and every weight value taken from it. A product is poisoned when either operand is; an
accumulator word is poisoned when any product added into it is, and stays poisoned
until the bank is released. A poisoned output element poisons the 64-bit lane it is
written to. Poison is counted per written lane in the completion record.

Weight poison is carried per value, not per tile: the weight stream decoder gives each
non-zero of a tile its own poison bit, from the sub-words of the bytes it is taken from
(a BF16 value's two bytes, an INT4 nibble's byte), and the bitmap scheduler puts that
bit on the weight slot that takes the value. A tile whose non-zeros lie in a clean and
a poisoned sub-word poisons only the products of the values from the poisoned one. A
data-field parity error on storage that holds weight values (the decoder's value slots
and tile queue, the scheduler's tile queue and group queue) poisons every value held in
the failing entry, whichever sub-words the values came from, since the stored poison
bits themselves cannot be trusted.
