Bitmap scheduler
================

``ri_bsch_top`` turns the tile stream into slot groups: ``NUM_SLOTS`` weight slots per
cycle (32 Vision-inference, 4 Sensor-hub), each with its value, that value's poison, row
tag and window column, issued to the activation window, the MAC array and the accumulator with the
delays of their pipelines. INT8 layers fill every slot with one weight; BF16 layers use
slot index ``4j`` for BF16 slot ``j`` (the cell mapping of the dataflow chapter, Slot
grouping (BF16)). FP8 layers (``layer.fp8``, with ``dtype`` INT8) use slot index ``2j`` for
FP8 slot ``j``, four quads per group at Vision-inference and one half quad per cycle at
Sensor-hub (dataflow chapter, Slot grouping (FP8)). Layers with INT4 weights
(``layer.wt_int4``) group as INT8 (W4A8) or
BF16 (W4A16) after converting each weight nibble, and carry the per-group scales to the
accumulator (INT4 weights, below). It follows the bitmap scheduler and the bitmap-controlled datapath of
"Acceleration of Engineering & Scientific Applications using Trivial Operand
Processing", chapters 7.10.2 and 7.10.5: priority encoders compact each tile's non-zeros,
and delay registers (M-dly, A-dly) keep the selects beside the data. Sub-blocks, one file
each in ``rtl/bsch``:

============== ==========================================================================
module         function
============== ==========================================================================
ri_bsch_pkg    local types: packer tile record, slot
ri_bsch_penc   priority encoder of one tile (element index of each non-zero, present
               bits, value index of each row's first non-zero)
ri_bsch_tq     stage I (bundle register, encoders, INT4 value conversion), tile queue
               with parity per field (banked writes, rotator read), registered tile
               ready; FP8 back window (second rotator) and first ``seg_last`` tile
ri_bsch_pack   INT8 slot packer: decision stage, slot select stage
ri_bsch_bquad  BF16 quad packer (Vision-inference): decision stage, select stage
ri_bsch_bprod  BF16 product packer (Sensor-hub): decision stage, item register
ri_bsch_fquad  FP8 quad packer (Vision-inference): front and back decision streams,
               select stage
ri_bsch_fhalf  FP8 half packer (Sensor-hub): decision stage, item register
ri_bsch_gq     group queue (parity per field), ``grp.int4``, INT4 spacing mark
ri_bsch_err    error reports of both queues and the scale-record buffer (one-entry
               wait registers)
ri_bsch_dly    delay line, valid reset and cleared by flush, data with enables
ri_bsch_top    scale-record buffer (ID 30), packer selection, injection of the three
               storages, issue register, FP32 and INT4 spacing, window barrier, delay
               lines
============== ==========================================================================

The layer selects the packer: BF16 ``dtype``, else FP8 when ``fp8`` is set (and
``wt_int4`` is not; the descriptor checks reject ``fp8`` with BF16 or INT4 weights, and
such a combination runs the ``dtype`` packer), else INT8. Only that packer sees group room
and pops tiles; the others keep their (empty) state. ``wt_int4`` turns on the INT4
conversion, the ``gend`` flag of the tiles and the scale records; without it ``gend`` is
ignored and the scheduler is the INT8 / BF16 one, cycle for cycle. The layer does not change while tiles
are held (a command ends with the scheduler idle or flushed).

Ports
-----

============================== ====== ========================================================
port                           dir    meaning
============================== ====== ========================================================
``i_clk``, ``i_rst_n``         in     clock, synchronous reset
``i_layer``                    in     layer (``dtype``, ``wt_int4``, ``fp8``,
                                      ``act_e5m2``, ``wt_e5m2`` only)
``i_csr``                      in     register fields (``inj_target``, ``inj_every``,
                                      ``inj_arm``, ``inj_mask[5:0]`` only): FIFO injection
``i_tile_valid``, ``i_tile``   in     tile bundle from the weight stream decoder
``o_tile_ready``               out    bundle taken (a register)
``i_wsc_valid``, ``i_wsc``     in     INT4 scale record (``wsc_t``) from the weight stream
                                      decoder: one per ``seg_last && gend`` tile, in tile
                                      order
``o_wsc_ready``                out    record taken (from the record buffer's count
                                      register alone)
``i_win_full [1:0]``           in     window buffer full flags
``o_sel_*``                    out    t0 to the window (``o_sel_valid``, ``o_sel_grp``,
                                      ``o_sel_kcol [S][KW]``)
``o_mac_*``                    out    t0 + 1 to the MAC array (``o_mac_valid``,
                                      ``o_mac_dtype``, ``o_mac_slot_valid [S]``,
                                      ``o_mac_wt [S][16]``, ``o_mac_wpoison [S]``)
``o_acc_*``                    out    t0 + 4 to the accumulator (``o_acc_valid``,
                                      ``o_acc_grp``, ``o_acc_slot_valid [S]``,
                                      ``o_acc_row [S][2]``)
``o_nz_slots [7:0]``           out    record statistic, t0
``i_flush``                    in     drop all work
``o_idle``                     out    nothing held or in flight
``o_err``                      out    error report (``ERRI_BSCH``)
``o_inj_done``                 out    pulse: a single-shot FIFO injection was applied
============================== ====== ========================================================

Unit boundary: no output depends combinationally on an input. Every output is a
register, or a register ANDed with a registered valid bit (``o_mac_slot_valid``,
``o_acc_slot_valid``), or an AND of registered status bits (``o_idle``), or a compare of a
count register (``o_wsc_ready``). In particular
``o_tile_ready`` is registered (below), so this unit adds no valid/ready path to the
interface chapter's list.

Priority encoders
-----------------

Element ``e = 4r + c`` of a tile is present when pattern bit ``15 - e`` is set; its values
are stored in ascending ``e``. The encoder computes, for every element, the number of
present elements below it (a prefix count) and scatters ``e`` to that position, so output
``j`` is the element index of the ``j``-th non-zero: row tag ``r = elem[j][3:2]``, window
column ``4 * tcol + elem[j][1:0]``. The same prefix count gives, for BF16, the value index
of the first non-zero of each row (``rbase[r]`` = the non-zeros of rows ``0 .. r-1``), and
the present bits in element order go with the tile. All 2^16 patterns are legal; the
count is the encoder's, and an assertion compares it with the tile's count.

Slot packing (INT8)
-------------------

A segment is the non-zeros of one block row in one K-slice, tile after tile, bitmap order
within a tile. A group takes the next ``NUM_SLOTS`` non-zeros of the segment and closes
when it is full or the segment's last non-zero (the ``seg_last`` tile) is taken. It never
closes because tiles are late: a partly filled group stays open and takes the next tiles
of its segment when they arrive. A tile may be split across groups. A null tile (count 0)
closes a group with no valid slot, the marker group. So the grouping is a function of the
tile stream alone.

Decision (stage A) looks at the ``H = WSD_TPC + 2`` oldest tiles of the tile queue: the
tiles up to and including the first ``seg_last`` tile belong to the open group's segment.
With ``off`` the non-zeros of the oldest tile already taken and ``f`` the slots already
filled, the available counts ``n0 - off, n1, ..`` are prefix-summed (``P0 = 0``); tile
``k`` is fully taken when ``P(k+1) <= NUM_SLOTS - f`` and split when it straddles that
bound. The group closes when the sum reaches the free slots or the ``seg_last`` tile is
fully taken. Fully taken tiles leave the queue; a split tile stays with its new
``off``. Tile ``k`` owns slots ``[f + Pk, min(f + P(k+1), NUM_SLOTS))`` starting at its
element ``j0`` (``off`` for the oldest tile, 0 otherwise).

Select (stage B): slot ``s`` takes element ``j0 + s - lo`` of the tile whose range holds
``s``, its value ``vals[j]`` with that value's poison ``poison[j]`` (a 16:1 select per
tile and an OR over the ``H`` tiles, the ranges being disjoint);
slots filled in earlier cycles of an open group are kept. The group's information
(``buf_id``, ``bank``, ``entry`` from its tiles, ``job_last``/``pg_last`` from the
``seg_last`` tile taken in the closing cycle, ``dtype`` from the layer, ``marker`` when
no slot is valid) goes with it; its slots are valid as a prefix.

Quad packing (BF16, Vision-inference)
-------------------------------------

The rule is the dataflow chapter's (Slot grouping (BF16)). A quad is one non-empty row
``r`` of a tile; quads follow stream order (tiles in column order, rows ascending). The
decoder's ``tcol`` is the tile column within the BF16 K-slice (``WIN_CH/8`` = 8 tile
columns, ``tcol`` 0..7); the window column of column position ``c`` is ``4 * tcol + c``
in BF16 elements, as for INT8 in bytes.

Decision (stage A) looks at the two oldest tiles. ``tk`` holds the rows of the oldest
tile already taken; the remaining rows ``rm0 = rows(tile 0) & ~tk`` give quad ``A`` (the
lowest). The group takes ``A`` and

* the next row of tile 0 when there is one (always a different row): ``tk`` adds both,
  or tile 0 is popped when they were its last rows;
* else, when tile 0 ends its segment (``seg_last``): nothing, the group has one quad and
  tile 0 is popped;
* else, when tile 1 is held: its lowest row if that row differs from ``A``'s (tile 0 is
  popped; tile 1 too when that was its only row, otherwise ``tk`` = that row), or nothing
  when the row is the same (one quad, tile 0 popped);
* else the decision waits for tile 1, since the grouping must not depend on arrival
  times.

A null tile (count 0) gives a marker group. The group's ``job_last`` and ``pg_last`` come
from the ``seg_last`` tile when the group takes that tile's last quad. A decision needs
room for two more groups in the group queue, as for INT8. One group per cycle at most;
up to two tiles are popped per cycle.

Select (stage B): quad ``q`` (0 the earlier) places its present column positions ``c``
on slot index ``16q + 4c``: value ``vals[rbase[r] + (present positions of row r below
c)]`` with that value's poison bit, row tag ``r``, ``tcol`` and ``c``. Absent positions, the other
slot indices and every field of them are zero, so ``o_mac_wt``, ``o_sel_kcol``,
``o_acc_row`` and the slot valid bits are zero outside the valid BF16 slots. The slot
valid bits of a BF16 group are not a prefix.

Product packing (BF16, Sensor-hub)
----------------------------------

Sensor-hub has one BF16 slot (slot index 0). Each decision takes the next non-zero of
the oldest tile in bitmap order, so the products of a quad come in column order and the
quads in stream order: value ``j`` with its poison ``poison[j]`` and element
``elem[j]``. The item carries
``grp.bpos`` = its column, ``grp.qlast`` when it is the last non-zero of its row, and the
segment's ``job_last``/``pg_last`` only on the last non-zero of the ``seg_last`` tile. A
null tile gives one marker item (``bpos`` and ``qlast`` zero). The BF16 K-slice is 2 tile
columns (``tcol`` 0..1). A dense tile takes 16 cycles.

Quad packing (FP8, Vision-inference)
------------------------------------

The rule is the dataflow chapter's (Slot grouping (FP8)). Quads are those of BF16 (one
non-empty tile row, stream order); FP8 K-slices and segments are those of INT8 (``tcol``
0..15, window column ``4 * tcol + c`` in bytes). A group takes the next quad of its
segment and each following quad of the segment while its row differs from every row
already taken, up to four quads; so a group holds one to four quads of different rows and
a dense tile is one group.

Decision. A decision over the tiles ``t0, t1, ..`` of one segment (``t0`` with the rows
``tk`` already taken) takes each tile's remaining rows in ascending order up to the first
row already in the group. It closes at that row (the tile is left partly taken, its taken
rows kept in ``tk``), at the segment's ``seg_last`` tile, or with four rows; without one of
these among the tiles shown it decides nothing and waits, since the grouping must not
depend on arrival times. The oldest tile is always taken whole (its remaining rows differ
and the group is empty there), and every tile taken adds a row, so four tiles always
decide.

FP32 spacing makes the grouping alone too slow for dense layers: every dense group covers
the four rows of its entry, so two groups of one segment would issue every other cycle.
The packer therefore runs two decision streams on the tile queue:

* the front: the oldest segment, from the queue head (four tiles shown);
* the back: the segments after the front's in the same job, from a second read port of
  the queue (``KB`` = 2 tiles after the back window's first entry). It starts in the cycle
  after the front segment's last tile (the first held ``seg_last`` tile, found from the
  queue entries' stored flags) is seen held and not ``job_last``, and not in a cycle in
  which the front closes; its window starts at that tile. It stops when the front closes
  and starts again on the next boundary. The back window's first entry is the tile before
  the back's next tile, so the boundary tile's parity is checked before the back takes
  anything.

Each cycle at most one group is decided, from the front unless the front's group would
share an accumulator (bank, entry, row) with the group decided just before it (the
``dep`` mark below) and the back's would not, or the front cannot decide. Both streams
apply the same decision, so each segment's groups are those of the rule and keep their
order; only groups of different segments (different entries) are interleaved, which
changes no accumulator's order of additions. The back stream never decides a group that
closes a ``job_last`` segment (nor a null tile): a job's end markers ride on the group that
issues last, after every other group of the job. A back stream continues into the
following segments of the job when it closes one.

Back tiles stay in the queue: entries leave only at the head. The back counts the tiles it
has taken whole (``nb``) and keeps its own partly taken rows; when the front closes its
segment it pops its own tiles and the ``nb`` back tiles in that cycle, and the back's state
becomes the front's. The back takes only tiles that pass both parity checks (and whose
window predecessors do): a tile with a parity error is left to the front, which shows,
poisons, holds and reports it as for every packer (Errors and FIFO injection).

Select (stage B): the decision registers the chosen stream's four tiles (value bytes,
poison, present bits, row bases, ``tcol``) and, for each quad ``q``, its tile and row. Quad
``q`` places its present column positions ``c`` on slot index ``8q + 2c``: the value byte
``vals[rbase[r] + (present positions of row r below c)][7:0]`` (bits [15:8] zero) with
that value's poison, row tag ``r``, ``tcol`` and ``c``. The odd indices and absent positions
are zero. The group has ``dtype`` INT8, ``fp8`` set and ``act_e5m2``/``wt_e5m2`` from the
layer (marker groups too); ``job_last``/``pg_last`` come from the ``seg_last`` tile of the
closing group, and a null tile gives a marker group.

Half packing (FP8, Sensor-hub)
------------------------------

Sensor-hub has two FP8 slots (slot indices 0 and 2). A group is one quad, issued as its
halves in order: half ``h`` (positions ``2h``, ``2h + 1``) takes one cycle when it has a
non-zero, position ``2h + k`` on FP8 slot ``k`` (index ``2k``). Each decision takes the
next half of the oldest tile: its first non-zero (value ``j``, element ``elem[j]``) and,
when the half has both positions, value ``j + 1``. The item carries ``grp.bpos = 2h``,
``grp.qlast`` on the quad's last half, and the segment's ``job_last``/``pg_last`` only on
the last half of the ``seg_last`` tile; a null tile gives one marker item. A dense tile
takes 8 cycles. The tile queue has no back window at Sensor-hub.

INT4 weights
------------

The rules are the dataflow chapter's (Weight groups (INT4)) and the numerics chapter's
(INT4 weights). Packing, grouping, slot placement, the FP32 spacing, the Sensor-hub
one-product-per-cycle issue and every delay are those of INT8 (``dtype`` INT8, W4A8) or
BF16 (W4A16); only the values, three group fields and one spacing rule differ.

* Values. Stage I (``ri_bsch_tq``) replaces each value ``vals[j]`` of a tile by the value
  of its nibble ``w4 = vals[j][3:0]`` (two's complement, -8..7) before the tile queue:
  W4A8 ``{8'h00, sign-extended w4}`` (the INT8 value in bits [7:0], as INT8 tiles carry
  it), W4A16 the exact BF16 value of ``w4`` from a 16-entry constant table (0 gives
  ``+0.0``, e.g. -8 is ``0xC100``, 7 is ``0x40E0``). Bits [15:4] of an INT4 value are
  ignored. All 16 values of every tile are converted (those beyond ``count`` are never
  selected); the tile queue stores and protects the converted values.
* Group end. The tile's ``gend`` is kept only with ``wt_int4``. The group that takes the
  last non-zero of a ``seg_last && gend`` tile (the segment's closing group) carries
  ``grp.gend = 1``, ``grp.scale`` = the record's scales and ``grp.sc_poison`` = the
  record's poison; every other group has them zero. INT8 and Vision-inference BF16: the
  group that closes the segment; Sensor-hub BF16: the quad's last product, the item that
  also carries ``job_last``/``pg_last``. A null tile with ``gend`` gives a group without
  valid slot (``marker = 1``) with ``gend`` and its record (and the job's end markers
  when it is the job's last tile). ``grp.int4 = wt_int4`` on every group of the layer,
  marker groups too. The fields travel in the group queue, the issue register and the
  A-dly line unchanged to ``o_acc_grp``, and are on ``o_sel_grp`` at t0.
* Scale records. ``i_wsc`` enters a two-entry record buffer (``ri_fifo``, 2 x 74 bits,
  one even parity bit per entry), so ``o_wsc_ready`` needs no input and one record per
  cycle is accepted. The scheduler takes a record at the port ahead of its segment
  (records arrive in tile order, so the buffer's head always belongs to the oldest open
  ``gend`` segment); the decision stage takes the head when it decides the segment's
  closing group and registers its scales and poison with the group. If the head is not
  there at that decision (a decoder that is late against the interfaces chapter), the
  decision waits, tiles and groups stay in order, nothing is dropped; the throughput is
  then the decoder's. A record whose parity fails is used with its poison set and is
  reported (FIFO ID 30, Errors and FIFO injection). An assertion checks that the
  record's ``entry`` equals the segment's entry (the entry is not used otherwise). A flush
  empties the buffer with the queues. ``o_idle`` is low while a record is held.
* Spacing (INT4). A group whose predecessor in stream order is a ``gend`` group of the
  same bank and entry (markers included, on either side) is marked ``dep`` when it is
  pushed into the group queue (``ri_bsch_gq`` keeps the bank, entry and ``gend`` of the
  last push, forgotten at a flush). At issue a ``dep`` group waits while the previous
  cycle issued a group (below, FP32 spacing); since groups issue in stream order that is
  its predecessor, so it waits exactly one cycle, and only then. A group of another entry
  after a ``gend`` group issues in the next cycle; the scheduler does not reorder groups
  to fill the bubble. With W4A16 the FP32 spacing marks groups as for BF16; a group may
  be marked for both reasons and still waits one cycle. Sensor-hub BF16: the rule applies
  to every item, so an item of the entry never issues in the cycle after the ``gend``
  item (the one-product case is the one the accumulator needs; the others cost at most
  one cycle per weight group and entry).

FP32 spacing
------------

The accumulator's FP32 adder has a two-cycle latency; the quad sums of a group reach it a
fixed time after the group's issue cycle (Vision-inference) or after its ``qlast`` item
(Sensor-hub). The decision stage marks a group (``dep``, kept in the group queue) when
its quad sums share an accumulator (bank, entry, row) with the group just before it in
stream order: Vision-inference, the same bank and entry and a common row; Sensor-hub, an
item that is both the first and the last product of its quad (a one-product quad) whose
row, entry and bank equal those of the quad just before it. A marker group clears the
comparison. FP8 quad sums follow the same rule (dataflow chapter, Slot grouping (FP8)):
Vision-inference, the same bank and entry and a common row with the group decided just
before it (in the interleaved order of the two streams, which is the queue's order);
Sensor-hub, a quad of one half whose row, entry and bank equal those of the quad just
before it. At issue a ``dep`` group waits while the group before it issued in the
previous cycle (``iss_vld_r``): groups leave the queue in the order they were decided, so
that group is its predecessor, and the wait is exactly one cycle. Any other distance is
left to the accumulator's forwarding. INT8 groups are never marked. An assertion checks that a
``dep`` group never issues in the cycle after another group.

Pipeline
--------

========= ==============================================================================
stage     action
========= ==============================================================================
I         tile bundle registered; one priority encoder per tile; INT4 values
          converted; tiles written to the tile queue (``TD`` = 32 / 8 tiles, 16 / 8
          used by layers without FP8 operands); scale
          records enter their buffer (2 entries)
A         decision on the oldest tiles (INT8: ``H`` = ``WSD_TPC + 2``; BF16: two, or one
          on Sensor-hub; FP8: four and two back tiles, or one on Sensor-hub), one group
          per cycle at most
B         slot select (INT8: and merge with the open group); a complete group is pushed
          to the group queue
GQ        group queue, 4 entries, parity on a data and a control field; stage A runs
          only while the queue can take two more groups (one in B, one decided now)
          and, for a ``gend`` segment's closing group, while a scale record is held
t0        issue register: ``o_sel_*`` to the window
t0+1      ``o_mac_*`` (``AWIN_SEL_LAT`` = 1 delay stage, the M-dly line)
t0+4      ``o_acc_*`` (``AWIN_SEL_LAT + MAC_LAT`` = 4 delay stages, the A-dly line)
========= ==============================================================================

The delay lines are the same for every operand type: the MAC array keeps ``MAC_LAT``
stages in BF16 and FP8 as in INT8, and the accumulator delays the row tags and group
information itself for its deeper quad reduction (dataflow chapter, Pipeline timing).
The ports carry no FP8 field at t0 + 1: ``o_mac_dtype`` is INT8 for an FP8 group, and the
FP8 fields are on ``o_sel_grp`` at t0 and ``o_acc_grp`` at t0 + 4.

Tile ready: ``o_tile_ready`` is a register. In each cycle it is computed for the next
cycle from the queue count after this cycle's pushes and pops and from the tiles taken
into stage I in this cycle: high when the queue then has room for the tiles in stage I
and a full bundle. This is the same condition as a combinational ready of the next
cycle, so throughput is unchanged; it is set after a flush (the queue is empty) and low
in the first cycle after reset.

Latency from a tile on the port to its group at t0 is five cycles when the window buffer
is full and the group closes in the tile's cycle (INT8 and BF16). Nothing after the
issue register stalls.

Issue
-----

The oldest group issues when ``i_win_full[buf_id]`` is set and, for a ``dep`` group
(BF16 FP32 spacing, INT4 spacing), the previous cycle issued nothing. After the group marked
``job_last`` of a buffer issues, no further group of that buffer issues until the window
has dropped ``i_win_full`` for it (it releases the buffer when the marker passes its
select stage and sets the bit again when the next fill is complete), so a late release
can never let the next job's groups read the old buffer. Marker groups issue under the
same rule, since they release the buffer. ``o_mac_slot_valid`` and ``o_acc_slot_valid``
are forced to zero outside their valid cycles.

Record statistic: ``o_nz_slots`` is the number of valid slots issued at t0 (0 in other
cycles and for marker groups). The completion record's ``nz_macs`` (data formats
chapter) counts non-zero weight slot issues times ``NUM_LANES``, which the verification
chapter reads as every stored non-zero weight of the streamed block rows once per pass
and pixel group. BF16 rule: one count per BF16 product, that is per valid BF16 slot (a
BF16 slot sets the slot valid bit of index ``4j`` only, never the three others). So a
Vision-inference BF16 group counts 1 to 8, a Sensor-hub BF16 item 1 (0 for a marker),
and a stored BF16 non-zero counts once, as an INT8 one does. FP8 likewise: one count per
FP8 product (index ``2j`` only), 1 to 16 per Vision-inference group, 1 or 2 per
Sensor-hub item.

Errors and FIFO injection
-------------------------

Internal storage of this unit with parity (errors chapter, Internal FIFO parity, IDs 13,
14 and 30):

=== =========== ========================================================= ===============
ID  storage     fields                                                    class
=== =========== ========================================================= ===============
13  group queue control: ``grp`` (buffer, bank, entry, markers,           control
                dtype, marker, ``bpos``, ``qlast``, ``int4``,
                ``gend``), ``dep``, slot valid bits, row tags, tile
                columns, column positions
13  group queue data: weight values and weight poison of every slot,      data
                ``grp.scale``, ``grp.sc_poison``
14  tile queue  control: the tile's pattern as encoded (element           control
                indices, present bits, row bases), ``count``,
                ``tcol``, ``entry``, ``seg_last``, ``gend``,
                ``job_last``, ``pg_last``, ``buf_id``, ``bank``
14  tile queue  data: ``vals`` (INT4: converted) and the 16 ``poison``    data
                bits (one per value)
30  scale-      data only: the whole record (``wsc_t``: the four          data
    record      scales, ``poison``, ``entry``), one bit
    buffer
=== =========== ========================================================= ===============

Each field of an entry has its own even parity bit, written with the entry.

Group queue (ID 13): both parity bits are checked when the entry issues.

* control-field error: ``o_err`` reports ``ERR_FIFO_CTRL`` from ``SRC_BSCH``, ``info`` =
  the group's entry (``addr`` 0); the group still issues and the command processor
  aborts the command (a command error);
* data-field error: ``o_err`` reports ``ERR_FIFO_DATA`` (same source and ``info``); every
  weight of the group is issued poisoned (``o_mac_wpoison`` set on all slots), and a
  ``gend`` group issues with ``sc_poison`` set (its scales are in the field), so its
  products, accumulators and (INT4) running sums are poisoned, and the command continues unless the error
  policy aborts it (a data error);
* both in one entry: one report, ``ERR_FIFO_CTRL``; the weights are poisoned as well.

Tile queue (ID 14): the queue is read several entries at a time (the ``H`` oldest tiles
go to the decision stage), so every head tile is checked where it is shown to the
packers, in every cycle it is shown; the parity trees sit between the queue's read
select and the packers.

* data-field error: the tile is shown with every ``poison`` bit set, so every weight
  taken from it (also the parts of a tile split across groups) issues poisoned, whatever
  the per-value poison it was stored with; ``o_err`` reports
  ``ERR_FIFO_DATA`` from ``SRC_BSCH``, ``info`` = the tile's ``entry`` field, ``addr`` 0;
  the stream continues (a data error, unless the policy aborts);
* control-field error: the tile is not used as it stands: the valid prefix of the head
  tiles ends before it, so neither it nor any tile after it is taken, and the packer
  waits (its open group stays open) until the flush of the command's abort empties the
  queue; ``o_err`` reports ``ERR_FIFO_CTRL`` (``info`` the tile's ``entry`` field as
  stored, ``addr`` 0), a command error, so the command aborts; ``o_idle`` stays low
  while the tile is held;
* both in one entry: one report, ``ERR_FIFO_CTRL``; the tile is held.

Scale-record buffer (ID 30, INT4 layers only): the record's one parity bit is checked at
the buffer's head, where the decision stage takes it.

* a mismatch: the record is taken with ``poison`` set, so the closing group carries
  ``sc_poison`` and the group's running sums in the accumulator are poisoned (the group's
  weights are not); ``o_err`` reports ``ERR_FIFO_DATA`` from ``SRC_BSCH``, ``info`` = the
  record's ``entry`` field as stored (which the failing bit may be), ``addr`` 0; the
  command continues unless the error policy aborts it (a data error). The record's
  ``entry`` is inside the protected field because the scheduler does not use it (an
  assertion compares it), so a wrong ``entry`` is a data error like a wrong scale;
* the report is made when the record is taken (one take per record, so once per record)
  and waits in a one-entry register of its own behind a group-queue report of the same
  cycle, a waiting tile-queue report and the flush cycle; it reaches ``o_err`` two
  cycles after the take at the earliest, and keeps ``o_idle`` low while it waits. While
  the register holds a report, a record whose parity fails is not offered to the packers
  (it stays at the buffer head and the decision of its closing group waits), as the
  scratchpad holds its reads while its error queue lacks room; so every failing record
  that is taken is reported, with its own ``info``. A clean record is offered as before,
  so error-free traffic is never held; a failing record right after another one costs
  at least one cycle (the register drains in the cycle after its take unless a
  group-queue report, a waiting tile-queue report or a flush cycle holds it). A record
  still in the buffer at a flush is dropped with it, unchecked and unused. The packers do
  not decide in a flush cycle, so no record is taken there.

Each entry is reported once: a reported flag per entry (reset, cleared when the entry is
written, set when its report is taken) keeps a tile that stays in the head window for
several cycles from reporting again. The first head tile with an unreported error is
offered each cycle; its report waits in a one-entry register behind a group-queue report
of the same cycle and behind a flush cycle, so it reaches ``o_err`` two cycles after the
check at the earliest. While that register is full no further tile-queue report is
taken; a tile with a control-field error stays in the head window until the flush, so
its report is never lost, but a second data-field error found while the register waits
is not reported if its tile leaves the queue before the register frees (its weights are
still poisoned). A report in the register keeps ``o_idle`` low.

Injection (``INJ_FIFO`` target, through ``ri_fifo_inj``: one hook for IDs 13 and 14, one
for ID 30, which is not contiguous with them): when
``i_csr.inj_arm`` is set, ``inj_target`` is ``INJ_FIFO`` and ``inj_mask[4:0]`` names the
storage, the next write (every write with ``inj_every``) stores the parity of the data
field (``inj_mask[5]`` = 0) or of the control field (``inj_mask[5]`` = 1) inverted:

* ID 13: the next push into the group queue; the error is reported when that entry
  issues;
* ID 14: the next write into the tile queue, which is the cycle's tiles from stage I: a
  single shot flips the first of them, ``inj_every`` every one; the error is reported
  when that tile reaches the head window.
* ID 30: the next record pushed into the scale-record buffer (every push with
  ``inj_every``) is stored with its parity bit inverted; the buffer has one field, so
  either value of ``inj_mask[5]`` flips it. The error is reported when that record is
  taken. Only layers with INT4 weights push records, so a shot armed for another layer
  stays armed.

``o_inj_done`` (the OR of both hooks) pulses one cycle after a single-shot injection is
applied; a single shot is not repeated until ``inj_arm`` has been cleared (the register file clears it on the
pulse). No other error is detected here.

Throughput
----------

INT4 layers have the throughput of INT8 (W4A8) or BF16 (W4A16) layers with the same
patterns: the conversion sits in stage I and the records are taken ahead. The only added
cost is the INT4 spacing: one cycle when a group of an entry directly follows, in stream
order, the ``gend`` group of that entry and would issue in the next cycle. In a dense
layer a ``gend`` segment is followed by the next block row's segment, so there is no
bubble; consecutive same-entry groups across a ``gend`` happen when a job streams one
block row (or the last block row of a job is the first of the next and both segments are
short), at most one bubble per weight group and entry. A record that arrives after its
segment's tiles holds the decision until it arrives.

One group per cycle is the ceiling. INT8: dense tiles (16 non-zeros) fill a 32-slot group
from two tiles, so two tiles per cycle give a full group every cycle. Tiles with about 8
non-zeros need four to five tiles per group (one of them split); ``H = 6`` covers that,
and the queue of 16 keeps enough tiles ahead at four tiles per cycle. A group closes at
the segment end with fewer slots, so the group count of a segment is
``ceil(non-zeros / NUM_SLOTS)``. BF16 Vision-inference: a dense tile gives two full
groups (rows 0, 1 and rows 2, 3), so dense layers issue 8 products per lane every cycle
at half a tile per cycle; a group never waits for spacing in a dense layer (consecutive
groups have different rows). Sparse tiles cost a cycle per one or two quads, plus a
cycle for each spacing wait. BF16 Sensor-hub: one product per cycle.

FP8 Vision-inference: a dense tile is one group of 16 products per lane, so one tile per
cycle is the full rate (256 FP8 MACs per cycle); the decoder delivers dense tiles at more
than twice that (weight stream decoder chapter, Throughput: 8,192 dense INT8 tiles in
3,362 cycles on ``wsd_perf_*``, ``make test``, 2.4 per cycle; an FP8 tile has the INT8
tile's 16 value bytes). Consecutive dense groups of
one segment share every row of their entry, so one stream alone gives one group every
other cycle; the two streams alternate between the front segment and the next. The back
stream's taken tiles stay in the queue until the front closes, so the queue must hold
the rest of the front segment, the whole next segment (up to ``KS`` = 16 tiles) and the
first tiles of the one after it, or the new pair waits for the decoder at each segment
change: with a 16-tile queue a dense stream loses about two cycles per 16-tile segment,
with 32 entries none. Hence ``TD`` = 32 at Vision-inference; layers without FP8 operands
count only 16 of them in the tile ready, so their tile ready and every cycle of their
issue are those of a 16-entry queue. Sparse FP8 tiles cost a cycle per group (one to
four quads) plus the spacing waits the back stream cannot fill (when it waits for tiles
or the next segment is the job's last). FP8 Sensor-hub: one half quad (up to two
products) per cycle.

Measured on the unit testbench (``make test``, ``bsch_perf_*``, INT8): Vision-inference,
tiles fed at four per cycle, dense 1.00 group per cycle, 50 % random patterns 0.97 groups
per cycle (the rest are cycles where the six oldest tiles hold fewer than 32 non-zeros
of the segment); Sensor-hub 1.00 group per cycle in both cases.

BF16 was first measured on a copy of the unit testbench that is not part of the
repository (the unit testbench now has BF16 tests of its own): the copy adds a BF16 grouping model written from the dataflow chapter (quads, pairs,
slot indices ``16q + 4c``, Sensor-hub items with ``bpos``/``qlast``, markers), checks
every group, slot, value, poison, row tag, window column and ``o_nz_slots`` at the same
three cycles, and checks that no two quad sums of one accumulator issue in consecutive
cycles. All nine tests (random, dense, single, absent, winfull, sweep, flush, reset,
perf) passed with two seeds on both configurations; spacing waits were observed in
every test except the dense ones. Groups per cycle: Vision-inference dense 1.00, 50 %
random patterns 0.87 (spacing waits and one-quad groups); Sensor-hub 1.00 item per
cycle. An injection test on the same copy (wrong ID, single shot on each field, every
push; INT8 and BF16, both configurations) saw exactly the expected reports, poisoned
weights and ``o_inj_done`` pulses. A mutant without the spacing wait was caught by the
spacing assertion.

INT4 unit tests
---------------

The unit testbench's model (``ri_tb_bsch_model``) is written from the dataflow and
numerics chapters: values from the nibble (W4A16 through the binary64 encoding of the
integer, independent of the scheduler's table), ``int4`` on every group, ``gend``, scale
and ``sc_poison`` on the closing group of each ``seg_last && gend`` tile, the INT4
``dep`` mark. The generator makes ``gend`` jobs as the decoder does (the segment's last
tile, a null tile with ``gend`` for a block row without a tile, random upper value
bits) with one record per such tile; a record driver offers the records in tile order,
0..8 tiles before their tile and at the latest with its bundle, or (late tests) only
0..20 cycles after the tile was taken. Every group is checked at its three cycles as for
INT8 and BF16 (side information including the scales, slot values, poison, row tags,
window columns); at every issue, no group of a (bank, entry) in the cycle after its
``gend`` group, a ``gend`` group only after its record was taken, and no bubble after a
``gend`` group when the next group (not ``dep``, same buffer) was already in the group
queue (its count is read from the design as a precondition only); with W4A16 also the
FP32 spacing checks. Tests, on both configurations: ``int4_a8``, ``int4_a16`` (mixed
patterns, half the jobs ``gend``), ``int4_space_a8``/``_a16`` (one-tile segments of one
entry back to back: every group after the first waits exactly one cycle; then two
entries: no wait), ``int4_late_*`` (records late: groups held), ``int4_null_*`` (mostly
null ``gend`` tiles), ``int4_flush`` (flushes with records in flight, W4A8 and W4A16),
``int4_scbpar`` (scale-record buffer, ID 30: with the scheduler drained, a single shot
with a random field bit and ARM left set over three ``gend`` jobs of clean tiles and
records: only the first record is poisoned, so only its closing group has
``sc_poison``, its weights are not poisoned, one ``ERR_FIFO_DATA`` report with
``info`` = that record's entry, one ``o_inj_done`` pulse; then ``inj_every`` over one
job: every record poisoned and reported in order, no pulse; eight rounds, W4A8 and
W4A16 by turns; three scheduler copies, without the poison, without the report, and
with the flip on the data strobe only, each failed it),
``int4_scbhold`` (ID 30 at the held corner, twelve rounds, W4A8 and W4A16 by turns:
with the tiles of a gend job held back, ID 30 every write until two records are in the
buffer, then ID 13 every write (data field) over the job, so every group issues with a
report and the first record's report waits behind them while the second failing record
is at the buffer head: every group's report and both records' reports arrive, compared
as a multiset of ``info`` entries, and every weight and every ``gend`` group's
``sc_poison`` is as the model has them; then ID 30 every write with a flush in the cycle
after the first failing take: exactly that record's report arrives, after the flush;
the test requires the held corner, counted from the design's report register, record
buffer head and group-queue reports, in at least half the rounds and a report waiting
in every flush cycle),
``int4_gqpar`` (group queue data-field injection on a ``gend`` group: weights poisoned,
``sc_poison`` set, one ``ERR_FIFO_DATA`` report). Each test also requires what it claims
to cover (records taken, ``gend`` groups with and without poisoned records, spaced and
unspaced neighbours, late records, null ``gend`` tiles).

Non-INT4 layers: the 34 earlier unit tests pass; in addition every one of them was run
once with the issue trace (``+TRACE``) against the scheduler before the INT4 change, with
the same seeds: every group issued in the same cycle with the same number (INT8 and
BF16, both configurations). That comparison is not a test of the repository (it needs
the earlier design).

FP8 tests
---------

The unit testbench's FP8 tests are ``bsch_fp8_*`` (``dv/unit/bsch/tests.list``); its
random layers keep the FP8 fields clear. On the scheduler's FP8 RTL with the bench before
those tests, whose random layer filled every field, so that a layer with ``fp8`` set (and
``dtype`` INT8) got FP8 groups its INT8 model did not expect, 45 of the 60 tests passed
(``make test``, ``bsch_*``) and these 15 failed for that reason: ``bsch_random_vis``,
``bsch_single_vis``, ``bsch_absent_vis``, ``bsch_winfull_vis``, ``bsch_sweep_vis``,
``bsch_flush_vis``, ``bsch_perf_vis``, ``bsch_tqpar_vis``, ``bsch_random_sen_s2``,
``bsch_dense_sen``, ``bsch_absent_sen``, ``bsch_flush_sen``, ``bsch_flush_sen_s2``,
``bsch_tqpar_sen``, ``bsch_wpois_sen``. A copy of the testbench with the layer's ``fp8``
cleared (not part of the repository) passed all 60 tests, and every one of them, run with
the issue trace (``+TRACE``) on that copy against the scheduler before the FP8 change,
issued every group in the same cycle with the same number (INT8, BF16 and INT4, both
configurations).

FP8 was checked only on a harness that is not part of the repository: a Python model of
the dataflow chapter's FP8 grouping (quads, groups of up to four rows, slot indices
``8q + 2c``, Sensor-hub halves with ``bpos``/``qlast``, markers) generates the tile
stream (jobs of random block rows and sizes, dense, random, one-row and multi-row
patterns, random value bytes with random upper bits and poison, decoder gaps of 0 to
50 %) and checks every issued group at t0 (side information, FP8 fields, window columns,
``o_nz_slots``), t0 + 1 (slot valid bits, weights, poison) and t0 + 4 (group, row tags),
each segment's groups in their order, every group issued once, no two quad sums of one
accumulator in consecutive cycles, and each job's ``job_last``/``pg_last`` on its last
issued group. Injection cases arm a single-shot tile-queue data-field flip (ID 14) and
check that the flipped tile's weights are all poisoned and that one ``ERR_FIFO_DATA``
report names its entry; flush cases flush mid-stream (back stream running) and check the
groups before it against the first stream and a second stream after it in full. All 67
cases of the final run passed (33 per configuration and one longer dense case; every
E4M3/E5M2 pair; 10 injection and 5 flush cases per configuration). Two faults planted on
copies failed it: no FP32 spacing wait (caught by the design's spacing assertion and,
with assertions off, by the harness's spacing check) and a back stream that ignores the
parity checks (its flipped tile issued without poison, at two of twelve injection times;
at the others the front took the tile). Not run on that harness: reset during FP8
traffic and control-field parity errors in FP8 layers. FP8 layers run at the top level in
the FP8 tests of ``make test`` (``dv/tests/fp8``).

Groups per cycle on that harness (no make target): Vision-inference dense (six jobs of 32
segments of 16 tiles, window buffers released two cycles after each job), 0.995 groups of
16 FP8 products per cycle (254.7 of the 256 FP8 MACs per cycle); the same packers with a
16-entry tile queue, measured during design, 0.880 (two cycles lost per segment change,
Throughput above). Random patterns
(70 % of the tiles present): 0.84 to 0.87 groups per cycle. Sensor-hub: dense 1.00 half
quad per cycle, random 0.99 to 1.00.

Tile queue structure and area
-----------------------------

The tile queue is a register file of ``TD`` entries of ``ptile_t`` (391 bits with the 16
per-value poison bits, plus the two parity bits and the reported flag) that is written up
to ``WSD_TPC`` entries per cycle and read ``H`` entries per cycle. Its selects:

* Writes: the entries form ``WSD_TPC`` interleaved banks (entry ``e`` in bank
  ``e mod WSD_TPC``; ``TD`` is a power of two, so this holds for ``WSD_TPC`` 1, 2 and 4;
  other counts keep an AND-OR select per entry). The tile that can write entry ``e`` is
  tile ``(e - wptr) mod WSD_TPC``, so stage I rotates its tiles (with their parity bits
  as written) once by the write pointer's low bits and every entry of a bank takes its
  bank's input under its write enable: ``WSD_TPC`` selects per bit instead of ``TD``.
* Reads: the ``H`` head entries come out of one logarithmic rotator by the read pointer
  (``rot_read``): level ``i`` keeps ``H - 1 + 2^i`` candidates with one 2:1 select by
  pointer bit ``i``, and the head positions share every level. That is 16 2:1 selects
  per bit at Sensor-hub (``H`` = 4, ``TD`` = 8) and 56 at Vision-inference (6, 32),
  against ``H * (TD - 1)`` = 28 and 186 for one ``TD``-to-1 select per head. The
  read-pointer bits fan out to every select of a level (394 bits per head position at
  the last level).
* FP8 back window (Vision-inference): a second rotator of the same form by the back
  pointer gives ``KB + 1`` = 3 entries (41 2:1 selects per bit), each with both parity
  checks. The first held ``seg_last`` tile comes from the entries' stored ``seg_last``
  and ``job_last`` bits, read in queue order from the head (one ``TD``:1 bit select per
  position) and priority-encoded; its use is checked by the back window's parity check
  of that entry.

The queue's indices are unsigned: a signed index (a size cast of a loop integer) reads
nothing in synthesis where the simulator reads the bits unsigned, which drops half of the
queue from the netlist.

Per-value poison (16 bits per tile where one bit would mark the whole tile) costs 15
flip-flops per tile in stage I's bundle register (60 Vision-inference, 30 Sensor-hub),
in each tile-queue entry (``TD`` = 32 and 8: 480 and 120), in the INT8 packer's stage B
tile register (``H`` = 6 and 4: 90 and 60) and in the Vision-inference quad packer's (2
tiles: 30), so 660 and 210 flip-flops (the decoder's tile queue is counted in its own
chapter). The queue's write rotation, the read rotator and the data-field parity trees
(272 inputs per written and per head tile) carry those bits; the INT8 select stage has a
one-bit 16:1 select per slot and tile beside the 16-bit value select (32 x 6 and 4 x 4).
The poison select and its parity bits are as deep as the value's.

A long path by design runs from the read pointer ``rptr_r`` through the head read and
the INT8 decision's pop count into ``o_tile_ready``; the record check (an AND of the
``gend`` tile flag and the record buffer's valid bit) is computed beside the pop count
and adds one gate at its end. The FP8 decision's pop count has the same start and end
and, beside it, the back stream's path from the back pointer ``bw_r`` through the back
rotator, its parity checks and its decision into the stream choice, which gates the pop
count.

Cells, area and setup slack of both configurations: (README, synthesis table). In the
``make synth`` unit runs of this tree (bsch:1, bsch:0) the worst path is the one above,
register to register from ``rptr_r`` into ``o_tile_ready`` (35 logic levels at
Sensor-hub, 52 at Vision-inference), and no input-to-output path exists. Before the FP8
packers (``make synth``, bsch:1; FIFO IDs 13, 14 and 30 and the record ports included)
the Sensor-hub scheduler had 6,527 flip-flops and its worst path ran from ``i_layer`` bit
40 into a tile-queue control-field parity bit ``tq_pc_r`` (24 logic levels). The FP8
packers, the 32-entry Vision-inference tile queue and its back window add 54 % to the
Vision-inference cells and 3 % to the Sensor-hub ones (not broken down by block).

Assertions
----------

Tile bundle prefix-valid; encoder count equals the tile count; INT4: a record taken has
the entry of its segment, only one packer takes a record and only one that is held,
no failing record is taken while a record report waits, no
``gend``, scale or ``sc_poison`` on a group of a layer without INT4 weights (nor a scale
record on a group without ``gend``), ``int4`` equals the layer's on every group, and no
group of a (bank, entry) issues in the cycle after a ``gend`` group of that (bank,
entry); BF16: end markers only on a group that closes its segment; tile queue never
overflows, pops only held tiles, and ``o_tile_ready`` only with room for a bundle; no
tile with a control-field parity error (or after one) is popped, and a parity report is
taken only when offered; the injection hook shot is single and one-hot; group
queue never overflows; each decision stage decides only with room for its group; INT8:
the open group is never full, the split offset is below the tile's count; BF16: a
partly taken tile has a row left, no null tile inside a segment, the two quads of a
group have different rows and one segment; Sensor-hub: the product offset is below the
tile's count; only one packer closes a group per cycle; one group per cycle at the
select stage; INT8 slots valid as a prefix, BF16 slots only on indices ``4j``;
``bpos``/``qlast`` zero for INT8; marker groups have no valid slot and every other
group has one; no issue without ``i_win_full`` of the group's buffer; a ``dep`` group
never issues right after another group; weights at ``t0 + AWIN_SEL_LAT`` and row tags
and group at ``t0 + AWIN_SEL_LAT + MAC_LAT`` equal what was issued at t0 (delay line
alignment, also checked inside each delay line). FP8: slots only on even indices, ``dtype``
INT8 and even ``bpos`` on every FP8 group, ``fp8``/``act_e5m2``/``wt_e5m2`` equal the
layer's on every group of an FP8 layer and zero otherwise, ``bpos``/``qlast`` zero at
Vision-inference; the quad packer's groups have rows that differ, four held front tiles
always decide, the back stream lies behind the front segment and in its job, the front
closes exactly where the back started, end markers only on a front group that closes its
segment, no null tile inside a segment; the half packer's halves start on their first
present position and stay within the tile's non-zeros.

Limitations
-----------

* Scale-record reports at the held corner (ID 30, ``int4_scbhold``) have run only on the
  unit bench: the top-level tests arm one FIFO shot at a time, and the corner needs a
  group-queue or tile-queue report in the cycles of a second failing record's take.
* The record's ``entry`` is compared with the segment's only by an assertion (simulation);
  a decoder that sends records out of order is not detected in silicon.
* The tile queue's stage I (bundle register and encoders) has no parity: it is a
  pipeline register, not storage; the tile queue (ID 14) and the group queue (ID 13) do.
* BF16 packing is defined for the two shipped slot counts (32: two quads; 4: one
  product per cycle); other counts are rejected at elaboration. FP8 likewise (32: four
  quads; 4: one half quad per cycle).
* FP8: the back stream finds the front segment's end from the stored ``seg_last`` flags.
  A control-field parity error that clears the flag of the front's last tile makes the
  back start at a later segment of the job; the front then holds at that tile and reports
  it (a command error, so the command aborts), and the groups the back issued before the
  abort belong to the aborted command. A flag set by an error is caught by the back
  window's check before the back takes a tile.
* FP8: when the segment after the front's is the job's last, its closing group waits for
  the front, so the last two segments of a job may issue with spacing waits; a job of one
  segment has no back stream.
