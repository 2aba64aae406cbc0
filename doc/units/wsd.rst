Weight stream decoder
=====================

``ri_wsd_top`` turns weight jobs into the tile stream of the bitmap scheduler. For each
pass entry ``e`` in ``br_lo .. br_hi`` of a job it streams the stored tiles of block row
``br_base + e`` whose column lies in ``[kc0, kc0 + KS)``, checks every header, column
index and pointer it reads (the format checks of the data formats chapter) and delivers
up to ``WSD_TPC`` tiles per cycle. ``KS`` is the layer's K-slice, ``layer.ks_cols`` tile
columns (compute dataflow chapter, Loop nest): ``WIN_CH/4`` for INT8 activations (16
Vision-inference, 4 Sensor-hub), ``WIN_CH/8`` for BF16 (8 and 2), and with INT4 weights
``min(G/4, that)``; the segment test, the metadata read extent and the tile decoder's
slice limit all use it, and the buffers are sized for the largest, ``WIN_CH/4``. A
``ks_cols`` of zero (a layer source that does not set the field) selects the element
type's full K-slice, ``WIN_CH/4`` or ``WIN_CH/8`` (the layer register, Pipeline). With
INT4 weights (``layer.wt_int4``) the values are nibbles and every ``gend`` job closes the
weight group of each block row of its range and hands the scheduler one scale record per
group-end tile (Weight groups, below). Sub-blocks, one file each in ``rtl/wsd``:

============== ==========================================================================
module         function
============== ==========================================================================
ri_wsd_pkg     local types: segment, cursor write-back, bundle tile, load tag, check report
ri_wsd_walker  job intake, cursor tables (two halves of the base and first-column tables),
               table selection and swap, preload start, cursor valid bits and epoch,
               entry walk, segment queue, segments in flight
ri_wsd_bload   base-table load of the walker (for a job or the next command's preload):
               pointer reads, pipelined first-column reads (request queue), their
               checks, the table writes of the load
ri_wsd_sadr    scale-record address of the walked entry (INT4, gend jobs)
ri_wsd_meta    metadata fetch: NMB segment buffers, header and column issue, read tags,
               flush drop
ri_wsd_tdec    tile decoder: header and column extraction, tile checks, bundles, write-back
ri_wsd_val     value fetch on both value ports, carried word, realignment, per-tile values
               and poison
ri_wsd_rdmux   value-port sharing: value reads first, column reads on idle port cycles,
               request registers, owner queues, response routing and flush drop
ri_req_reg     request register with a skid: valid and address to the scratchpad from
               registers, the scratchpad's ready enabling only those registers
ri_wsd_tq      tile queue (8 tiles Vision-inference, 4 Sensor-hub), up to ``WSD_TPC``
               pushed and popped per cycle, banked, two-field parity
ri_wsd_scq     scale-record queue (INT4; 41 records Vision-inference, 23 Sensor-hub),
               one push and one pop per cycle, two-field parity (FIFO ID 29), records
               in a RAM wrapper
============== ==========================================================================

Tile fields
-----------

``tile_t`` as in ``ri_pkg``: ``pattern`` and ``count`` from the header, ``tcol`` the
column minus ``kc0``, ``entry = e``, ``seg_last`` on the last tile of a segment,
``buf_id`` and ``bank`` from the job on every tile, ``job_last`` and ``pg_last`` (the
job's ``pg_last``) on the last tile of the job's last segment (entry ``br_hi``). When that
segment is empty the markers ride on a null tile (``count = 0``, pattern 0, entry
``br_hi``, ``seg_last = 1``). ``vals[j]`` is the ``j``-th non-zero: INT8 in bits
``[7:0]`` with the upper bits zero; BF16 in bits ``[15:0]``, the two value bytes
little-endian (byte ``2j`` of the tile's values in ``[7:0]``, byte ``2j+1`` in
``[15:8]``); INT4 in bits ``[3:0]`` with bits ``[15:4]`` zero, nibble ``j`` of the tile's
values (the low nibble of value byte ``j/2`` for even ``j``, its high nibble for odd
``j``; two's complement, not sign-extended: the scheduler extends it). Entries beyond
``count`` are zero, so the padding nibble of an odd INT4 count is never delivered; the
byte that holds it is read, and it is the byte of value ``count - 1``.

``gend`` (INT4 weights, ``wsd_job_t.gend``): in a ``gend`` job the last tile of every
segment carries ``seg_last`` and ``gend``, and every pass entry ``e`` of the job's range
``br_lo .. br_hi`` without a tile in the K-slice gets a null tile (``count = 0``, pattern
0, ``tcol`` 0, entry ``e``, ``seg_last``, ``gend``, ``buf_id`` and ``bank``, and
``job_last`` with the job's ``pg_last`` when ``e = br_hi``). A job without ``gend``
produces exactly the stream above (a null tile only for an empty last segment, without
``gend``). The decoder does not require ``wt_int4`` for ``gend``; the loop nest sets it
only with INT4 weights. A segment with no tile produces nothing and reads nothing.

``poison`` is per value: ``poison[j]`` belongs to ``vals[j]`` and is set when a byte the
value is taken from came from a poisoned 64-bit sub-word: INT8 value byte ``j``, BF16
either of bytes ``2j`` and ``2j+1``, INT4 byte ``j/2`` (both nibbles of a byte share its
sub-word's poison). Bits ``j >= count`` are zero, so a null tile has none. A tile whose
values span a clean and a poisoned sub-word therefore delivers its clean values
unpoisoned, and only the products of values taken from the poisoned sub-word are
poisoned (compute dataflow chapter, Poison). A tile that failed a data-field parity
check inside the decoder (its bundle's value words in the value slots, FIFO ID 4, or its
data field in the tile queue, FIFO ID 3; Parity, below) is delivered with all 16 bits
set: every value of it stays poisoned, whichever sub-words it came from.

Pipeline
--------

=========== ============================================================================
stage       action
=========== ============================================================================
L           ``i_layer`` registered once at the unit input (every sub-block uses the
            copy; a zero ``ks_cols`` becomes the element type's ``WIN_CH/4`` or
            ``WIN_CH/8``); the layer changes only at a command's dispatch and jobs come a
            few cycles later through the loop nest's job queue, so the copy is current
J           job register; ``pg_first`` (or a new base table) clears the cursor valid bits
            and toggles the epoch in the cycle the job is taken
W1          cursor table read at entry ``e`` (base, first column, working); one entry per
            cycle; an entry with a segment still in flight waits (hazard list)
W2          base or working cursor selected by the entry's valid bit; segment test
            ``tile < tile_end`` and ``ncol < kc0 + KS``; segment or null segment queued,
            with its scale-record address (gend jobs, Weight groups)
SEG         segment queue (4 Vision-inference, 2 Sensor-hub)
M           segment takes a metadata buffer (4); its header words are read one per
            cycle on the metadata port, its column words one per cycle on a value port
            the value fetch leaves idle; a gend segment then reads its scale record's
            word on the metadata port; each read passes a request register (one
            cycle) before the scratchpad
D           tile decoder on the oldest complete buffer: up to ``WSD_TPC`` tiles, checks,
            bundle out, cursor write-back at the segment end; the bundle holding a
            group-end tile pushes the segment's scale record into the scale-record queue
V           bundle takes a value slot (8 Vision-inference, 4 Sensor-hub); its words are
            read on both value ports (through the port sharing's request registers),
            except a first word it shares with the previous bundle of its segment
F2          oldest complete slot: words shifted to the bundle's first byte (value window
            of ``VWIN = 16 x WSD_TPC`` bytes: 64 Vision-inference, 32 Sensor-hub)
F3          values cut per tile, each with its poison bit; tiles pushed to the tile queue
TQ          tile queue (8 / 4), bundle of up to ``WSD_TPC`` prefix-valid tiles
=========== ============================================================================

Latency from a job to its first tile is about 14 cycles plus the read latency twice
(metadata, then values, each behind its request register) when the base table is
loaded; a base-table load adds its own cost once per pass (below), a swap of a preloaded
table four cycles (Cursor scheme). A ``gend`` segment's
buffer completes one metadata-port cycle later (its scale word follows its header
words).

Cursor scheme
-------------

Three tables in ``ri_ram_1r1w`` wrappers, every field with its own even-parity bit
(Parity), are read together at one entry:

* base table: base cursor ``{first tile, first value offset, end tile, end value
  offset}`` from pointers ``b`` and ``b+1``;
* first-column table: the first column index of each non-empty block row;
* working-cursor table: ``{tile, value offset, next column}`` written at the end of every
  segment: the first tile not streamed yet, its value offset and its column index (read
  as the column that ended the segment, so an empty segment is recognised without a
  read); written by the write-backs only.

The base and first-column tables have two halves of ``acc_entries`` (128 / 32) entries:
the walk reads the current half, a base-table load (``ri_wsd_bload``) writes the other
(the spare) and never the current one (asserted), so a load runs beside the walk. A
pointer of the load writes its entry's base fields, a returned first column its entry's
first-column field, each through its table's own write port, so neither write reads the
table again; a write-back writes the working cursor. A working cursor is used only after
a write-back of the current pixel group has set its valid bit (below), so no table is
cleared. A segment carries only the fields the tile decoder needs. The tables are 81,
17 and 57 bits wide, 256, 256 and 128 entries at Vision-inference, 64, 64 and 32 at
Sensor-hub, all with ``FORCE_MACRO`` (the wrapper chooses the macros: Area).

A flop per entry says whether the working cursor belongs to the current pixel group. All
bits are cleared in the cycle a ``pg_first`` job is taken, so the first job of a pixel
group reads the base cursor with no extra cycle. Write-backs carry the epoch (one bit,
toggled at each clear) of the job that read the cursor; a write-back of an older epoch
(a segment of the previous pixel group still draining) writes the RAM but does not set
the valid bit. An entry is read again only after its previous segment has been written
back: the walker keeps the entries of the segments between W2 and the write-back (at most
8) and stalls W1 on a match. Jobs that cover few entries (depthwise) can meet this
hazard; jobs covering many entries never do.

Table selection, in the job register: a job uses the current half when it holds the
job's pass (``br_base``) and image (``wt_ptr_base``, ``wt_col_base``, ``wt_tiles``,
``wt_val_bytes``, ``kc_total``) and the job is not its command's first (``cmd_first``);
else the spare half when a completed load left exactly that pass (``br_base``,
``br_cnt``) and image there, which becomes current in one cycle (swap; the walk starts
three cycles later, when the scale-record pass base of ``ri_wsd_sadr`` has followed the
new ``br_base``); else a load of the spare half for the job, then the swap. A flush
invalidates both halves.

Load (``ri_wsd_bload``): each pointer of the pass is read as the one scratchpad word that
holds it, or as two words when it straddles one (the image base is only 4-byte aligned;
at Vision-inference one pointer in four of a misaligned image, at Sensor-hub every
pointer of one), one read per cycle, and checked when complete; pointer ``b`` writes the
base cursor of entry ``b-1`` and, for a non-empty block row, queues the first-column
read of the entry (an 8-entry request queue with even parity, FIFO ID 10), which goes
out before the next pointer read, so the column reads are pipelined behind the pointers
instead of following them as a second phase. A returned first column is checked and
written. A column report is held until every pointer is checked, so the reports keep the
order of the previous version (pointer checks of the pass first, then first columns in
entry order). The load's reads take the metadata port in the cycles without a segment
read, so segments of earlier jobs keep their metadata reads during a load.

Preload of the next command (``i_pre_valid``, ``i_pre_layer``, registered at the unit
input): while the command processor announces the next command (it will run next, may
overlap, and the running command is in its last pass, so none of its jobs needs another
table), the decoder loads that command's first pass (``br_base`` 0, ``min(br_total, E)``
entries, ``E/2`` with INT4 weights) into the spare half, once per announcement, when the
spare half holds no unused table and no job waits for a load. The command's first job
then finds it and swaps. A preload reports nothing: a failed check or a poisoned word
leaves the half unusable, and the command's first job loads it again and reports the
error as for any load. A job that needs the load engine while a preload of another pass
runs stops the preload (no new read; its outstanding reads are counted off). The
announcement is withdrawn at an abort of the running command, and the flush drops the
table. So a weight image that a DMA command rewrites in place is never read through a
stale table: such a command lies between the two in the queue, and the later command is
then not announced.

Cost per pass (unit bench ``wsd_perf_vis`` and ``wsd_perf_sen``, every port ready in
every cycle, a job's wait for its table from the job register to the walk, bench
monitor ``table wait``): the previous version took 273 cycles for 64 entries at
Vision-inference and 80 for 16 at Sensor-hub (pointers as two halves, then the column
phase: about ``4 x br_cnt``, about 520 cycles for 128 entries by extrapolation); this
version 137 and 44 (about ``2 x br_cnt``: one metadata-port read per pointer and per
non-empty block row, plus the read latency), and 1 cycle (the swap, then three to the
walk) when the table was preloaded (``wsd_pre_*``). The same bench monitor on the
streams of ``wsd_int8_vis``: 155 cycles for 48 entries, 199 for 65 (ports ready in a
random 75 % of cycles). From a command's layer to its first tile (``wsd_pre_fast_vis``,
ports and tiles always ready, the bench offering each job with 90 % probability per
cycle; measured only): 179 cycles for the first command (65 entries, loaded), 23 to 26
for the seven preloaded ones (29 to 65 entries), whatever the pass size.

Read scheduling
---------------

Metadata: a segment reads the header words of its first ``L = min(KS, tiles left in the
row)`` tiles (``KS`` of the layer's element type) and the column words of tiles 2 .. ``L
+ 1`` (the last one only while it exists in the block row): the column that ends the
segment is the next segment's cursor. Word counts come from the low address bits, so a
segment needs at most ``HW`` header words and ``CW`` column words (3 and 2 in both
configurations); each word is read once and every header or column index in it is used.
Two issue pointers walk the buffers in order: header words go on the metadata port
(the base-table load's reads take its cycles without a header read), column words on a
value port (below), so
a segment's header and column reads overlap and a segment of five metadata words takes
three cycles of the metadata port. The words land in the segment's buffer as they
return, while earlier segments are decoded; four buffers hide the read latency and let
the next segments' metadata be fetched while the current one streams. The buffer is
complete when both pointers have passed it and every word has returned. The segment
queue in front of the buffers holds four segments at Vision-inference and two at
Sensor-hub, whose segments (at most four tiles) take at least two decoder cycles each.

Values: the tile decoder cuts a segment into bundles of at most ``WSD_TPC`` tiles whose
value bytes fit the ``VWIN``-byte window (``WSD_TPC`` dense INT8 tiles, so an INT8
bundle always holds ``WSD_TPC`` tiles unless the segment ends; ``WSD_TPC/2`` dense BF16
tiles, whose values take ``2 x count`` bytes; an INT4 bundle holds ``WSD_TPC`` tiles
like INT8, whose values take ``ceil(count/2)`` bytes, so a dense INT4 bundle is half a
window). Value offsets advance by the tile's value bytes: ``count`` for INT8, ``2 x
count`` for BF16, ``ceil(count/2)`` for INT4 (each INT4 tile starts on a byte, data
formats chapter). A bundle covers ``NVW`` words at most
(3 Vision-inference, 5 Sensor-hub). The bundles of a segment are contiguous in the value
array, so a bundle that continues the previous one of its segment (``cont``) from the
middle of a word shares that word with it: the word is not read again but taken from the
carry register, which holds the last word of the slot that left the window stage last
(slots leave in order). Each value word of a segment is therefore read once. The words a
bundle does read (its fresh words) alternate between the value ports, the first on port
0, so a bundle of four dense INT8 tiles that continues its segment is fetched in one
cycle. Each port keeps its requests in order with its own tag queue; a request that is
not accepted stays offered unchanged. The bundle's slot is reserved before any of its
reads is issued, so responses (no backpressure) always have room.

Request registers (``ri_req_reg``): every scratchpad request of the unit (metadata port,
value ports 0 and 1) leaves from an output register, valid and address, with a second
register (skid) behind it. A request is taken into the skid when the output register
holds a refused one, and the requester's ready is the skid's empty flag, a register; the
scratchpad's ready only enables the two registers (the output takes the skid or the new
request). So no path runs from a requester's address adder into the scratchpad's
arbitration, nor from the scratchpad's ready into a requester's issue logic, and a
requester that is accepted every cycle issues one read per cycle, one cycle later than
without the registers. A held request stays offered, unchanged, until accepted; the
registers are not flushed (a request taken is issued).

Value-port sharing (``ri_wsd_rdmux``): a value read always has the port it asks for; a
column read takes a port without a value read (port 1 first, since every bundle's first
fresh word is on port 0) whose request register can take it. Each port keeps the owner
and column tag of every request it takes, in order, in its owner queue, and routes each
response back to the value fetch or, with its tag, to the metadata buffer. Neither the
owner queues nor the request registers are flushed: every request taken returns.

Outstanding reads and the flush: the metadata port counts its reads from the cycle the
request register takes them; ``i_flush`` turns that count into a drop count (including a
read taken in the flush cycle), and the responses of those reads are discarded as they
return. The value ports drop in the port sharing: at ``i_flush`` each port takes the
number of reads its owner queue holds (including one taken in the flush cycle) as its
drop count and passes none of their responses on, so the value fetch and the column
reads restart their own counts at the flush and issue new reads at once.

Weight groups (INT4)
--------------------

Ports (``ri_wsd_top``): ``o_wsc_valid`` (output), ``o_wsc`` (``wsc_t``, output) and
``i_wsc_ready`` (input), valid/ready: one scale record per tile delivered with
``seg_last && gend``, in tile order, ``poison``, ``entry`` and ``scale[r]`` the BF16
scale of channel ``4b + r`` (bytes ``2r .. 2r+1`` of the record). The record is offered
no later than the bundle that holds its tile: it enters the scale-record queue in the
cycle the tile decoder emits that tile, at least three cycles (the value stage's two,
the tile queue's one) before the tile can be offered. The scheduler takes it when it
closes the segment; the decoder does not wait for that (the queue is deep enough,
below). ``poison`` is the poison bit of the record's 64-bit sub-word as read (or a
data-field parity error in the queue, Parity). ``o_wsc_valid`` is low for a head record
whose control field fails its check and from then on (the decoder halts), and while the
decoder is halted for any other reason.

Segments. A ``gend`` job produces one segment for every entry of its range: the stored
tiles in the K-slice, or a null segment (no metadata words) when there is none; the
segment's last tile (or its null tile) carries ``gend``. Each ``gend`` segment reads its
scale record: the walker computes the record's address at W2 and the segment carries it
through the segment queue into its metadata buffer.

Addresses, without a multiplier in a per-cycle path. The record of pass entry ``e`` and
group ``grp`` is at ``scale_base + (br_base + e) x scale_pitch + 8 x grp`` (data formats
chapter, Scale table). The walker keeps ``scale_base + base_br x scale_pitch`` in two
registers (a 16 x 12-bit product, then the add) that change only when a table swap
takes a new ``br_base``; the walk restarts three cycles after the swap at the earliest,
so they are settled (asserted at every walk cycle). For each job it
registers ``br_lo x scale_pitch`` (an 8 x 12-bit product) and the pass base plus ``8 x
grp`` from the job register in the cycles between the job's intake and its first walk
cycle (W1); its first entry's address at W2 is their sum, and every later entry's the
previous one plus ``scale_pitch`` (entries are walked in order, one per cycle). Each
product has a register stage of its own and is smaller than a 16 x 16 multiply (about
1.5 ns at the slow corner, against the 2.5 ns cycle); W2 adds one adder and a 2:1
select.

Scale reads. A ``gend`` segment's metadata buffer reads, after its header words, the
scratchpad word that holds the record, on the metadata port through the same issue
pointer, request register and tag queue (the tag says the word is the scale word and
which 64-bit sub-word is the record); the response stores only that sub-word and its
poison bit in the buffer, which is complete when its header, column and scale words
have all returned. So a ``gend`` segment costs one metadata-port read more (one read for
a null segment, which costs none otherwise), the records follow segment order, and a
segment's tiles are decoded only once its record has arrived (the tile waits for its
record). A base-table load takes only the metadata-port cycles without a segment read,
so a queued segment's header and scale reads go first.

Queue (``ri_wsd_scq``, FIFO ID 29): first-word fall-through, one push (tile decoder) and
one pop (``i_wsc_ready``) per cycle, ``SCQ_DEPTH`` = value slots + 1 + tile queue +
``WSD_TPC`` + the scheduler's tile queue (``TD``, ``ri_bsch_tq``: ``2^ceil(log2(3 x
WSD_TPC + 2))``) + the scheduler's group queue (4) = 8 + 1 + 8 + 4 + 16 + 4 = 41 records
at Vision-inference and 4 + 1 + 4 + 2 + 8 + 4 = 23 at Sensor-hub. Why: a record waits from
the cycle its tile leaves the tile decoder until the scheduler closes that tile's
segment, so the records held are at most the tiles between the two points when every
segment has one tile (a bundle never mixes segments, so a value slot then holds one
tile): the value slots, the window-stage register, the decoder's tile queue, and in the
scheduler its input stage, tile queue and group queue. A bundle of a ``gend`` segment
is not emitted while the queue is full (the tile decoder's fire waits for
``o_push_ready``, a register), which a dense or 1-tile-segment stream does not reach
with this depth unless the scheduler holds more tiles than listed. The wait cannot
deadlock: every queued record belongs to a tile that has left the tile decoder, and the
tiles behind it flow on to the scheduler without the queue, so the scheduler can close
those segments and take their records. At 75 bits per
entry with its two parity bits, the queue holds 3,075 bits at Vision-inference and 1,725
at Sensor-hub. It is written once (push) and read once (the next head) per cycle, so the
records sit in a ``ri_ram_1r1w`` wrapper with ``FORCE_MACRO`` (the array is below the
wrapper's 4,096-bit macro threshold, which would leave it as flip-flops with their write
enables and a 23:1 or 41:1 read select): two ``fakeregfile_32x46`` macros at Sensor-hub,
two ``fakeregfile_64x64`` at Vision-inference. The RAM reads the next cycle's head entry
in every cycle (its output holds the head); a record pushed into a queue that is empty
after the cycle's pop is the next head but readable from the RAM only the cycle after
its write, so it is also kept in one bypass register and offered from there for that
cycle. Push to offer stays one cycle, the count, ready and valid are those of a
flip-flop FIFO, and the parity bits are stored and checked as before. The depth formula repeats the
scheduler's tile-queue depth; a change there needs the same change here (the reason is
written beside the parameter).

Flush and errors: ``i_flush`` empties the queue with the tile queue. A failed format
check stops the decoder: the tile is not delivered and no record is offered any more.

Format checks
-------------

Reported on ``o_err`` with class ``ERR_FORMAT``, source ``SRC_WSD``, ``info =
{block row [31:16], tile position in the block row [15:4], check [3:0]}`` and ``addr``
the scratchpad byte address of the item (header, column index or pointer). The first
failure stops the decoder: no new reads start, no tile is delivered, and nothing moves
until ``i_flush``. Tiles of the stream before the failing one are delivered only if
they left the tile queue by the cycle of the report: the halt, registered in that cycle,
stops the tile queue's output, so the tiles of the failing bundle before the failing
tile (and any still in the value stage or the queue) are not delivered; the unit bench
measures this (``wsd_valbytes_sen``: 51 of the 56 tiles before the failing one
delivered; ``wsd_valbytes_vis``: 700 of 716).

In the cycle of the report no segment ends. When the failing item is the column that
ends a segment, the bundle of that cycle takes the segment's last tiles to the value
stage without ``seg_last``, ``gend``, ``job_last`` and ``pg_last``, and the segment is not
popped, its cursor is not written back and a ``gend`` segment's scale record is not
pushed: the markers agree with what is withheld (Assertions). None of those tiles leaves
the unit (above), and the scheduler and the accumulator need no marker of the failing
segment: the abort's flush empties the decoder, frees both window buffers, clears the
scheduler's wait for a window release and returns both accumulator banks to the allocated
state (errors chapter, Command errors and the abort sequence).

========================= ====================================================================
where                     checks, in priority order
========================= ====================================================================
pointer ``b`` (load)      POISON (either half), PTR_BOUND (tile > ``wt_tiles`` or offset >
                          ``wt_val_bytes``), PTR_ORDER (below pointer ``b-1``), VAL_BYTES for
                          an empty block row whose offsets differ (reported for row ``b-1``);
                          address of pointer ``b``, position 0
first column (load)       POISON, COL_RANGE (``>= kc_total``); position 0
tile (decoder)            POISON (header or column word), POPCOUNT (popcount != the 16-bit
                          count), ZERO_COUNT, COL_RANGE, COL_ORDER (not above the
                          previous column of the row), VAL_BYTES (last tile of the row: value
                          offset after it != end offset, the offset advancing by ``count``
                          bytes per tile for INT8, ``2 x count`` for BF16 and
                          ``ceil(count/2)`` for INT4, so a BF16 row whose offsets differ by
                          an odd byte count always fails); header
                          address for POISON of the
                          header, POPCOUNT, ZERO_COUNT and VAL_BYTES, column address otherwise
column ending a segment   POISON, COL_RANGE; it is read with the segment, so it is checked
                          before the next K-slice streams it
cursor (walk)             COL_ORDER when the next tile of a row lies before the job's K-slice:
                          an earlier job did not stream it (a depthwise image with a tile off
                          the block diagonal); column address, its position
========================= ====================================================================

A poisoned pointer, header or column index cannot be trusted and fails the command
(POISON); a poisoned value only sets its own bit of ``tile.poison``.

Throughput
----------

Per cycle the decoder examines ``WSD_TPC + 1`` segment positions, delivers up to
``WSD_TPC`` tiles and sees the tile that ends the segment in the same cycle, so segments
follow each other without a gap across block rows. The value window holds ``WSD_TPC``
dense INT8 tiles, so at Vision-inference every INT8 bundle has four tiles except the
last of a segment, and a segment of 16 tiles is four bundles in four cycles whatever its
sparsity. Per 16-tile segment the ports carry, at the image alignment where both arrays
start inside a word: three header words on the metadata port; two column words and the
value words on the two value ports. A dense segment has eight or nine value words and
the scheduler takes two tiles per cycle (eight cycles a segment), so the decoder runs
ahead and waits on the tile queue. A segment with 50 % random zeros (about 128 values)
has five or six value words; with its two column words that is about 3.5 cycles of the
value ports and three of the metadata port, within the four cycles of the decoder, so
the decoder delivers close to four tiles per cycle, above the about 3.5 tiles per cycle
the bitmap scheduler takes there (4.5 groups of a segment). The tile queue holds 8
tiles at Vision-inference and 4 at Sensor-hub (at least four ahead in both).

BF16 at Vision-inference: a segment is at most 8 tiles (``KS = 8``); a dense BF16 tile is
32 value bytes, so a bundle holds two dense tiles (64 bytes, three words at most) and the
two value ports deliver them in one or two cycles. The BF16 array takes 8 BF16 slots per
cycle, two quads of a dense tile's four rows, i.e. one dense tile (32 value bytes) every
two cycles, 16 value bytes per cycle on average; the decoder's value path carries up to 64
bytes per cycle, four times that. Measured on the private smoke bench described under
Verification (tile ready always high, 128 output channels x 128 K elements, dense, four
pixel groups of four K-slices, base-table load included): 4,096 BF16 tiles in 3,001 cycles
(1.36 tiles per cycle, 2.7 times the 0.5 the array takes; 3,919 and 5,821 cycles when the
three read ports and the tile ready are each high in a random 75 % or 50 % of cycles),
4,096 INT8 tiles in 1,660 cycles (2.47 per cycle against the scheduler's 2). The top-level
BF16 matrix multiply (``perf_bf16_v``, ``make test``) is in the README's Measured results.

INT4 weights: the tiles, bundles and segments are those of INT8 (the same ``WSD_TPC``
tiles per bundle and cycle), with half the value bytes per non-zero (``ceil(count/2)``
per tile), so the value ports carry at most half the INT8 words for the same tiles and
the value fetch keeps the INT8 rate. The metadata port carries one read more per
``gend`` segment (its scale word) and one per null ``gend`` segment. A dense segment of
``KS`` tiles has two or three header words, so with its scale word it stays within the
decoder's ``KS / WSD_TPC`` cycles per segment (4 at Vision-inference for ``G >= 64``, 2
for ``G = 32``); a segment of one tile needs two metadata-port cycles (header and scale
word) where the decoder would take one, so in a ``gend`` job of single-tile segments the
metadata port, not the value path, sets the rate (about two cycles per segment), against
one slot group per segment in the scheduler. Measured on the unit bench (``wsd_perf_*``,
every port and the tile ready always high, one pass of ``E/2`` block rows, four INT8
K-slices of tile columns, two pixel groups, ``G = 256``; the same tiles as INT8 and as
INT4 with the loop nest's ``gend`` jobs; seeds of the test list): Vision-inference dense
8,192 tiles, INT8 3,362 cycles, INT4 2,341; 50 % of the tiles present with random
patterns, 4,082 tiles, INT8 1,777, INT4 1,765. Sensor-hub dense 512 tiles, INT8 845,
INT4 588; 248 random tiles, INT8 425, INT4 416. The target (INT4 no slower than INT8 for
the same tiles) is asserted by those tests. Single-tile segments, ``G = 32``
(``wsd_seg1``, measured only, no target): Vision-inference 512 segments, 1,248 cycles
without ``gend`` and 1,442 with it (every job ends a group, 512 records: 2.4 and 2.8
cycles per segment; without ``gend`` the four metadata buffers' turnaround, about
``SPM_RD_LAT`` plus the request register and the decode, already sets the rate of
single-tile segments); Sensor-hub 128 segments, 337 and 377 cycles (64 records, every
other K-slice ends a group).

Sensor-hub: the scheduler takes at most four non-zeros per cycle, so at most one tile
of four or fewer non-zeros per cycle. Four value slots (a slot lives about
``SPM_RD_LAT + 3`` cycles from its reservation to the window stage) give about two
thirds of a bundle, 1.3 tiles, per cycle, and a 4-tile queue keeps four tiles ahead;
half the Vision-inference counts, which halves the value path's storage.

The top-level performance test ``perf_conv1x1_v`` (``make test``; 1x1 convolution, 256
input and 128 output channels, 256 pixels, operands in the scratchpad, dense and with
50 % random weight zeros) measures the decoder with the rest of the block: its figures
are in the README's Measured results.

Decoder alone (private bench, Verification; every read port and the tile ready high in
every cycle; 32 block rows x 64 tile columns, two pixel groups of all K-slices, 4,096
tiles), this version against the previous one: Vision-inference dense INT8 1,693 cycles
(1,660) with the base-table load and 1,551 (1,551) for the pass again without it; 50 %
random zeros 1,199 (1,164) and 1,057 (1,055). So the request registers add no cycle per
request; the base-table load's column phase (about ``4 x br_cnt`` instead of
``3 x br_cnt`` cycles) and the registers' one cycle of latency add about 35 cycles once
per pass. Sensor-hub: dense 6,267 (6,215) and 6,125 (6,106), 50 % zeros 4,223 (4,146) and
4,081 (4,037), 0.67 and 1.0 tiles per cycle, against the Sensor-hub scheduler's four
non-zeros per cycle (0.25 dense tiles, about 0.5 half-sparse tiles per cycle). Sensor-hub
throughput was not measured at the top level.

Parity
------

Every storage of the unit carries even parity with the error-injection IDs of the
INJ_FIFO target (errors chapter, Internal FIFO parity and Error injection; the unit's
``i_csr``). IDs 3, 4 and 29 have a data and a control field; IDs 5 to 10, 34 and 35 have a
control field only:

=== ============================== ================================ =====================
ID  storage                        parity bits                      checked when
=== ============================== ================================ =====================
3   tile queue (``ri_wsd_tq``)     data: ``vals`` and the 16        the tile queue offers
                                   ``poison`` bits of each tile;    the tile
                                   control:
                                   ``pattern``,
                                   ``count``, ``tcol``, ``entry``,
                                   ``seg_last``, ``gend``,
                                   ``job_last``, ``pg_last``,
                                   ``buf_id``, ``bank``
4   value slots (``ri_wsd_val``)   data: each value word with its   the window stage
                                   sub-word poison (one bit per     takes the slot
                                   word, also kept for the carried
                                   word); control: the bundle
                                   descriptor (header, tile mask
                                   and tile descriptors, first
                                   word, word count, carry flag)
5   segment queue and the          one bit per queue entry (the     queue entry: when
    walker's in-flight list        segment) and per in-flight       popped; in-flight
                                   entry (the pass entry)           entry: every cycle
                                                                    it is held
6   metadata buffers               one bit per header word and per  the tile decoder
    (``ri_wsd_meta``)              column word (with its poison),   uses the head buffer
                                   one over the scale record (the   (words the segment
                                   64-bit sub-word with its         reads; the record
                                   poison), one over the segment    of a gend segment)
                                   descriptor and read plan
7   metadata read-tag queue        one bit per tag                  its response returns
8   value read-tag queues (two)    one bit per tag                  its response returns
9   port owner queues (two)        one bit per entry (owner and     its response returns
                                   column tag)
10  cursor tables and the load's   one bit per base cursor, first   the walk tests the
    column-request queue           column and working cursor of     entry (the field it
                                   each entry, one per queued       selects; the base
                                   column request                   always); a request
                                                                    when its read is
                                                                    issued
29  scale-record queue             data: the four scales and the    the queue offers the
    (``ri_wsd_scq``, INT4)         poison bit; control: the entry   record
34  cursor valid bits (walker)     one even-parity bit over the     every cycle
                                   ``acc_entries`` valid bits
35  epoch (walker)                 a parity bit equal to the epoch  every cycle
=== ============================== ================================ =====================

IDs 34 and 35 are control state (errors chapter, error classes: parity on other control
state): a mismatch is ERR_CTRL_PAR, fatal, reported before any other report of the cycle;
the decoder halts as for FIFO_CTRL, and the command processor stops the block until reset.
The valid bits' parity bit is cleared with the bits (a ``pg_first`` job, a new base table,
a flush) and toggles when a write-back of the current epoch sets a bit that was clear
(the bit read at the write-back's entry); the epoch's parity bit toggles with the epoch.

The scale record is data in the queue (ID 29) but, while it waits in its metadata
buffer, part of ID 6, which has a control field only: a parity error of a buffered
record halts the decoder (FIFO_CTRL) like one of its segment's headers.

Outcome. A data-field error is ERR_FIFO_DATA (a data error): the tile (ID 3) or every
tile of the bundle (ID 4) is delivered with every ``poison`` bit set (all its values
poisoned, not only those of a poisoned sub-word), or the scale record (ID 29)
is offered with ``poison`` set and reported when the scheduler takes it, and the stream
continues, unless the policy makes the command processor abort. A scale record whose
control field (ID 29, the entry) fails is not offered, nor any record after it, and the
decoder halts as for ID 3's control field. A control-field error of any ID is
ERR_FIFO_CTRL (a command error): the decoder halts as after a format check, nothing is
delivered from the cycle after the report on (the tiles of the failing entry come later
than that: a segment, metadata buffer, tag or cursor is used at least two cycles before
any tile it produces reaches the tile queue's output), and it stays halted until
``i_flush``. An offered tile whose control field fails is not delivered, nor any tile after
it. A read-tag or owner entry that fails is not used: its response is written nowhere
(it is still counted as returned, so the flush's drop counts stay exact). The command
processor's abort flushes the decoder, which empties every queue and buffer, drops the
responses still due and reloads the cursor table (the flush clears the base table's valid
flag), so no corrupted entry outlives the command. ``o_err`` carries one report per cycle
in the order FIFO_CTRL, FORMAT, FIFO_DATA; a lower report of the same cycle is dropped (its
data is poisoned all the same) and nothing is reported once halted, so each error is
reported once. A value word shared by two bundles of a segment (the carried word, Read
scheduling) is checked again by the second bundle: when it failed in the first, the
second's tiles are poisoned too, without a second report. ``addr`` and ``info`` are 0 for
both parity classes.

Injection (``ri_fifo_inj``, IDs 3..10 contiguous, a second hook for ID 29 and a third for
IDs 34 and 35): while
``csr.inj_arm`` is set,
``csr.inj_target`` is INJ_FIFO and ``inj_fifo_id(csr.inj_mask)`` is one of the unit's IDs,
the next write into that storage has its stored parity bit flipped: for IDs 3 and 4 the
data field when ``inj_fifo_ctrl(csr.inj_mask)`` is 0, the control field when it is 1; IDs 5
to 10 take either value on their control field. The write is:

* ID 3: the first tile of the next push; ID 4: the next value word written from a
  response (port 0 before port 1) or, for the control field, the next bundle taken;
* ID 29: the next scale record pushed (data field when ``inj_fifo_ctrl`` is 0, control
  field when it is 1). Its hook is built while ``ri_pkg::FIFO_IDS`` counts ID 29
  (``FID_WSD_SCQ < FIFO_IDS``, as in this version: ``FIFO_IDS`` = 30); the unit bench
  forces the flip on the queue's input (Verification);
* ID 5: the next segment pushed (its queue entry and, for a segment with tiles, its
  in-flight entry, written in the same cycle);
* ID 6: the next write into a metadata buffer, in the order descriptor (a segment
  taking the buffer), header or scale word, column word of value port 0, of port 1;
* ID 7: the next metadata-port read taken (load or header read); ID 8: the next value
  read taken (port 0 before port 1); ID 9: the next read taken by either value port
  (port 0 before port 1);
* ID 10: the next write of the cursor tables or the load's column-request queue; of
  several in one cycle the load's base write, else its first-column write, else its
  request push, else a write-back's working cursor takes the flip;
* ID 34: the next write of the cursor valid bits (their clear at a ``pg_first`` job or a
  new base table, or a write-back setting a bit); ID 35: the next epoch toggle. Both
  take either value of the field bit; their hook (a third ``ri_fifo_inj``) is built
  while ``FIFO_IDS`` counts ID 35.

A single shot (``inj_every = 0``) is applied once and pulses ``o_inj_done`` (registered,
the cycle after); it is not applied again until ``inj_arm`` has been low. With
``inj_every`` every write is flipped and ``o_inj_done`` stays low. A shot whose write is
dropped before it is used (for example by a flush) leaves no report.

Unit boundary
-------------

No unit input reaches a unit output combinationally: the base-table load takes its bases
into registers when it starts (the next command's layer is registered at the unit input),
and the whole layer is registered at the unit input (Pipeline, stage L), which also keeps
the input port delay off the tile decoder's check path into ``o_err``. The flow's
input-to-output report (``make synth``, wsd:1) lists no path of the unit (Timing). The
scratchpad requests ``o_meta_valid``, ``o_meta_addr``, ``o_val_valid`` and ``o_val_addr``
are flip-flop outputs (request registers, Read scheduling), and ``i_meta_ready`` and
``i_val_ready`` reach only the enables of those registers. ``o_tile_valid``/``o_tile``
still depend combinationally on registered state inside the unit (tile queue read, its
parity checks and the halt).

Area
----

Cells, macros and area of both configurations: (README, synthesis table). Before the FP8
path the Sensor-hub decoder (``make synth``, wsd:1) had 8,595 flip-flops. The macros
are the three cursor tables and the scale-record queue, each a ``ri_ram_1r1w`` wrapper
with ``FORCE_MACRO`` (Cursor scheme; Weight groups, Queue), tiled by the wrapper: at
Sensor-hub two ``fakeregfile_64x64`` for the base table, one each for the first-column and
working-cursor tables and two ``fakeregfile_32x46`` for the queue; at Vision-inference
four, two and one ``fakeregfile_128x64`` and two ``fakeregfile_64x64``.

The goal of at most 50,000 cells at Sensor-hub is not met (README, synthesis table). The
cells are flip-flop storage with its write enables and read selects (metadata buffers, value
slots and the window register, tile queue 4 x 313 bits, segment queue, tag and owner
queues), the parity trees of the tile queue (272-bit data-field trees at push and pop per
tile), the value realignment (a 40-byte window shifted by up to 7 bytes, a 32-byte cut per
later tile) and the tile decoder's per-position extraction, checks and adders. The storage
that is left is read whole or written from several ports in one cycle, or is at most eight
entries deep, where a one-cycle-read RAM would need a bypass entry as wide as the rows it
replaces (Limitations). The segment descriptor carries 20-bit tile indices and value offsets
(the descriptor's field widths) in both configurations; narrower Sensor-hub fields (15 bits
cover its 32 KiB scratchpad) would need the pointer checks to reject offsets beyond the
scratchpad (the descriptor check does not bound the weight image by the scratchpad) and
per-configuration types, and were not made.

Segments (two in the Sensor-hub segment queue, four in the metadata buffers) carry the
cursor's 12-bit position in the block row and none of the table's fields for a rewrite.
The tile decoder computes each position's header address, column address and block-row
position from one full-width base each (small adds per position); the metadata buffers
keep the record address as its word and sub-word; a later tile's value shift uses the
five offset bits inside the 32-byte window. The registered ``i_pre_layer`` is a full
``layer_t``; synthesis keeps only the fields the preload reads (five image fields,
``br_total``, ``wt_int4``).

The Sensor-hub segment queue is two entries deep (Read scheduling); two metadata buffers
instead of four would save their flip-flops too but cut the Sensor-hub decoder's own
rate by about a quarter (decoder alone, Verification), so it keeps four. No flip-flop
array of the unit is above the flow's 4,096-bit memory guard in either configuration
(the unit's ``make synth`` runs pass the flow's memory check), so the decoder keeps the
flow's guard. The metadata buffers and value slots stay flip-flops by design: the tile
decoder and the window stage read every word of the head entry in one cycle, and the words
land one at a time from up to three read ports in one cycle, which no one-write-port wrapper
without a write mask serves. The value words are stored per port (fresh word ``i`` of a slot
in port ``i mod 2``'s storage as its word ``i / 2``), so each word register has one writer,
and the window stage puts the words back in order with one word-wide 2:1 select (shift by
the carried word).

Per-value poison (Tile fields): a tile carries 16 poison bits, so a tile-queue entry is
313 bits with its two parity bits, 15 flip-flops per entry more than one poison bit per
tile would take: 120 at Vision-inference (8 entries, 2,504 bits, below the 4,096-bit
guard) and 60 at Sensor-hub (4 entries), with their bank write and read selects, and
data-field parity trees of 272 bits at push and at pop for each of the ``WSD_TPC``
tiles. The value stage's register keeps one poison bit per window byte.

Timing
------

Setup slack of both configurations: (README, synthesis table). Before the FP8 path the
Sensor-hub worst path (``make synth``, wsd:1) ran from the metadata port's read data
``i_meta_rsp_data`` into the working-cursor table macro's write data (28 logic levels);
the unit had no input-to-output path.

Per-value poison adds no logic level to the value stage's paths: value ``j``'s poison is
one window poison bit (INT8 byte ``j``, INT4 byte ``j/2``) or the OR of two (BF16),
selected by the element type and gated by ``j < count`` like the value itself; it enters
the tile queue's data-field parity tree, nine XOR levels at 272 inputs. The scale-record
queue adds two paths: its macro output through its parity check to ``o_wsc_valid``, and
``i_wsc_ready`` through the pop into the macro's read address.

Every scratchpad request of the unit leaves from a request register (Read scheduling),
so no path runs from the base RAM's output through the load's request address adder into
the scratchpad's arbitration, and the scratchpad's ready reaches only the enables of the
request registers (no requester's issue logic, counter or tag queue). Whole-block
figures: (README, synthesis table).

The tile decoder is the deepest stage: header and column extraction (24:1 and 32:1
selects at Vision-inference), popcount, the check chain and the byte prefix sums decide
how many tiles leave in the cycle and where the bundle stops. Every examined position's
tile index, value offset, tile offset in the block row and both report addresses are
computed beside the checks (``g_ahead``), the first stopping position is found as a
one-hot vector, and the decision only selects among the precomputed fields (AND-OR
selects, no adder after the position select); the write-back's parity bit is an XOR
tree after that select. The value stage cuts each tile from a 64-byte window (a 64:1
byte select per value byte) after a 32:1 byte shift of three words. Parity checks sit
where an entry is used and end in the decoder's error and halt registers: the head
metadata buffer's words (after the buffer select), each returned tag and owner entry,
the cursor entry read by the walk.

Assertions
----------

Segment queue and in-flight list never overflow; every write-back matches the oldest
segment in flight; a load never writes the table half being walked; a swap happens only
with no load running and no walk cycle; the walk uses a loaded table; the load's
column-request queue never overflows and one single-shot flip reaches one write; every
load response has a read outstanding; every response has a tag (or, on a shared value port, an
owner); a request not accepted stays offered and unchanged (the load's requests, the
value fetch's, the column reads', and every request register towards the scratchpad);
a request register's skid is full only while its output register holds a request; a
value port is given to one requester per cycle and the column read to one port (one-hot);
segment buffers and value slots hold every word a segment or bundle needs; header and
column responses land inside their buffer, and two column responses of a cycle are
different words; the read counts stay in range; a carried value word is the word the
bundle starts in; position 0 of a segment is in the segment; bundles fit the value window
and are prefix-valid; the decoder progresses when no check fails; a segment is popped
with every bundle that holds its last tile and only then, and ``gend``, ``job_last`` and
``pg_last`` ride only on a ``seg_last`` tile; the tile bundle is prefix-valid; a halting
report on ``o_err`` is a single pulse; no tile is delivered after a failed check; a
bundle's first tile starts at window byte 0; the injection hook applies a single shot
once and names one storage at a time (``ri_fifo_inj``).

INT4 weights and group ends: a scale record is pushed with every bundle that holds a
group-end tile and only then (tile decoder, both directions); every delivered tile with
``seg_last && gend`` had its record pushed, in tile order and with its entry (a shadow
list of the pushed entries in the top, simulation only); ``gend`` only with
``seg_last``; the scale-record queue never overflows; a scale word is read only for a
``gend`` segment and lands in its buffer; an INT4 value has bits ``[15:4]`` zero and
nothing is delivered beyond ``count`` (the padding nibble is ignored); the pass base of
the record addresses is settled at every walk cycle; ``ks_cols`` lies in ``1 ..
WIN_CH/4``.

Verification
------------

Unit bench (``dv/unit/wsd``, ``ri_tb_wsd``, tests ``wsd_*`` in its ``tests.list``, both
configurations), written from the data formats, dataflow and interfaces chapters: a
scratchpad responder serves the metadata port and both value ports (latency
``SPM_RD_LAT``, each port's ready high in a random 75 % of cycles, 50 % in the poison
tests, always in the performance tests; poison per 64-bit sub-word); the bench's own
encoder builds INT8 and INT4 images (INT4 with INT8 or, one command in three, BF16
activations: ``ks_cols`` then ``min(G/4, WIN_CH/8)``; pointers, headers, columns, values packed as the
formats chapter says, a scale table with a random pitch of at least ``8 x NG``) from
randomly generated tiles (random, dense or single-bit patterns, 5 % to 100 % tile
density, up to 80 block rows and ``3 KS + 2`` tile columns at Vision-inference, 24 and
14 at Sensor-hub), and the jobs follow the loop nest (passes of ``E`` or ``E/2``
entries, one or two pixel groups, K-slices of ``ks_cols``, ``gend`` and ``grp`` as the
dataflow chapter defines them, or ``gend`` off; optionally a random entry range per
K-slice, the image then having no tile outside it). The expected tiles and records are
computed from the generated tiles, not from the encoded bytes: every tile is compared
field by field (pattern, count, tcol, entry, seg_last, gend, job_last, pg_last, buf_id,
bank, poison, all 16 values), null tiles included, and every scale record (poison,
entry, four scales); the bench takes a record only after its group-end tile was
delivered (as the scheduler does) and then requires ``o_wsc_valid``, which checks that
the record was offered no later than its tile. Tests: ``wsd_int8``, ``wsd_int4``,
``wsd_int4_nogend``, ``wsd_mixed_rng`` (INT8 and INT4, entry ranges), ``wsd_int4_pois``
(poisoned value sub-words and scale records, 40 % tile and record ready), ``wsd_valbytes``
(an INT4 row with one value byte more than the sum of ``ceil(count/2)``: one FORMAT
report with its block row, position, VAL_BYTES and header address, only tiles before the
failing one, idle after the flush), ``wsd_scqpar_d`` and ``_c`` (ID 29 parity: the flip
is forced on the queue's flip input for one push (the bench has no register file); data: the record offered poisoned and one FIFO_DATA;
control: one FIFO_CTRL, no record from the failing one on, no tile after the report),
``wsd_perf`` and ``wsd_perf_sp`` (the INT4-against-INT8 target, Throughput),
``wsd_seg1`` (measured only), ``wsd_curv_par`` and ``wsd_epoch_par`` (IDs 34 and 35: a
single shot armed through the bench's ``i_csr`` injection fields, as the register file
drives them, at a random cycle of an INT8 stream; one ``o_inj_done``, exactly one
CTRL_PAR report from the decoder, no tile after it beyond the bundle of the report
cycle, the tiles before it as the model gives them), each ``_vis`` and ``_sen``;
``wsd_pre_vis``, ``wsd_pre_fast_vis``, ``wsd_pre_sen`` and ``wsd_pre_bp_sen`` (preload: 8 to 10 INT8 commands of
one pass, their images in disjoint scratchpad regions; while a command runs, from a random
cycle after its first job, the bench announces the next one as the command processor
does, one announcement in four a decoy that differs in one image field; every tile is
checked, and the loads started for jobs are counted: one for the first command and one
per decoy, so every other command's first job took the preloaded table and no decoy was
used; ``_fast`` with every port and the tile ready always high, ``_bp`` with ports ready
in a random 50 % and tiles in 40 % of cycles). Run on this version: all 30 tests of the
list passed (``python3 dv/bin/runtests.py --filter
'^wsd_'``). Planted faults in
copies of the RTL, each run on three seeds of one stream test at Sensor-hub, all caught:
INT4 nibbles swapped, no null tile for an empty entry of a ``gend`` job, record poison
dropped, record address stepping by 8 instead of the pitch, ``br_lo x scale_pitch``
taken as zero (ranged test), the null tile of a ``gend`` job always carrying
``job_last``.

The split of the base-table load out of the walker (``ri_wsd_bload``) and the area
changes of this version (scale-record queue in a RAM wrapper, the tile decoder's address
and position fields from one full-width base each, the metadata buffer's descriptor
without the record address, the value stage's later-tile shift on the window's offset
bits) were compared with the version before them on the unit bench: a private binding
(not in the repository) wrote every port of ``ri_wsd_top`` each cycle (job ready,
request valid and address of the three scratchpad ports, tile valid and tile fields,
record valid and fields, idle, error report; a payload compared only while its valid is
high), and every test of the unit list, both configurations, ran on both trees with the
same seed and zero-initialised state: the traces are identical (22 of 22, 100 % of
cycles), and the 22 tests pass on both. The walker split alone was also compared with the
payloads unmasked: identical.
Top-level tests on the version with the table halves and the preload (with the command
processor's announcement connected at the top level): the Sensor-hub list of the command
processor chapter (Verification status, command overlap with the decoder's preload), 29
passed, 0 failed, among them ``err_fmt_*_s`` (pointer and column reports unchanged),
``err_fifo_ctrl_s`` (ID 10 among the control-field IDs) and ``wt_reload_s``; the
Vision-inference tests were not run (build stopped by the machine's memory limit twice).

On the version before it, top-level tests were not run: the Verilator builds of ``ri_tb_top``
for the Vision-inference performance tests (``perf_conv1x1_v``, ``perf_bf16_v``,
``perf_int4_a8_v``, ``perf_int4_a16_v``) and for the Sensor-hub subset (66 tests:
``conv*``, ``matmul*``, ``sparse*``, ``int4_*``, ``err_fifo_*``, ``err_fmt_*``,
``err_desc_s``, ``ext_*``, ``rand_s``) were each stopped by the shared machine's memory
limit (the C++ compiler killed), so every one of those tests counts as failed, not run.
As the decoder's ports behave cycle for cycle as before on the unit bench, the
performance figures of the previous version (Throughput) are expected unchanged; that
is not measured.

A private smoke bench (not part of the repository, as the activation window's) drove
the previous version (before INT4 weights);
it ran ``ri_wsd_top`` alone in both configurations with three scratchpad read ports (latency 3,
ready high in a random 75 %, 100 % or 50 % of cycles), random BBCSR images (INT8 and
BF16, 1 to 12 block rows, up to ``3 KS + 2`` tile columns, from empty rows to dense), the
job stream of the loop nest (all K-slices of one to three pixel groups), random tile
backpressure and flushes at random points of a stream (reads in flight), and compares
every delivered tile field by field, markers and null tiles included, with a model of
the tile fields above. It injects one control-field error into each of FIFO IDs 3 to 10
and one data-field error into IDs 3 and 4, and checks the single report and its class,
``o_inj_done``, the halt (control) or the poisoned tiles and the complete stream (data),
and the stream after the flush. Seeds 1 to 12 pass in both configurations on the final
RTL (16 seeds at Sensor-hub before the last change). Planted faults in copies of the
RTL: the column phase writing the first column as zero fails (a cursor parity report
on every run), and the port sharing keeping no drop count at the flush fails (a value
response without an outstanding read, asserted); without flushes in flight the second
was not caught, hence the bench's flushes at random points.

Top-level tests on this version (Sensor-hub only): ``conv1x1_s``, ``matmul_s``,
``dw3x3_s``, ``dense_int8_s``, ``sparse_mix_s``, ``matmul_block_s``, ``err_sw_abort_s``,
``err_race_count_ks_s`` and the four ``err_fmt_*_s``: 12 passed, 0 failed. On that version
the top-level bench did not build as committed: the reference model's reserved-bit mask of
compute descriptors named ``rsvd13`` and ``rsvd14``, which the package then called
``scale_base`` and ``scale_pitch``; the run used a copy with those two lines renamed (the
mask unchanged for layers without INT4 weights). The Vision-inference top-level build was
stopped by the machine (a terminated compiler) before any test ran, and was not repeated;
none of these tests has INT4 weights.

Top-level tests (``dv/bin/runtests.py``) on the previous version: ``matmul``, ``conv1x1``,
``conv3x3_s2``, ``dw3x3``, ``dense_int8``, ``bf16_matmul`` and ``bf16_rand50`` in both
configurations, ``sparse_rand50_v``, ``sparse_block_v``, ``sparse_rows_v``,
``sparse_runs_v``, ``matmul_rand50_v``, ``sparse_mix_s``, ``matmul_block_s``, the four
``err_fmt_*`` tests and ``err_race_count_ks`` in both configurations,
``err_sw_abort`` in both configurations and ``perf_conv1x1_v``: 34 passed, 0 failed;
``err_race_count_v`` and ``_s`` fail as listed in the known issues (the race cannot occur
in the first K-slice). The top-level injection tests of FIFO IDs 5 to
10 are not part of the unit's work (errors chapter).

Integration
-----------

``i_csr`` (``csr_t``, input, from the register file's ``csr``) gives the injection fields
``inj_target``, ``inj_every``, ``inj_arm`` and ``inj_mask`` (ID bits ``[4:0]``, field bit
``[5]``, ``ri_pkg`` ``inj_fifo_id`` and ``inj_fifo_ctrl``); ``o_inj_done`` (output,
one-cycle pulse) goes to the register file with the other units' ``o_inj_done``. The
scratchpad request outputs are registered (Unit boundary); the scratchpad may take a
request in any cycle it is offered, and the decoder never withdraws one.

``i_pre_valid`` and ``i_pre_layer`` (``layer_t``) connect to the command processor's
``o_wsd_pre_valid`` and ``o_wsd_pre_layer`` (the next command's announcement, Cursor
scheme); both are registered at the unit input. Tied low, the decoder loads every table
for its job, as before.

``o_wsc_valid``, ``o_wsc`` (``wsc_t``) and ``i_wsc_ready`` connect to the bitmap
scheduler's scale-record input (Weight groups); ``o_wsc_valid`` and ``o_wsc`` come from
the queue's registers through its parity check and the halt. The ID 29 injection hook
follows ``ri_pkg::FIFO_IDS``: it is built when ``FID_WSD_SCQ < FIFO_IDS`` (30 IDs), with
no other change. ``o_idle`` also requires the scale-record queue to be empty, so a
scheduler that does not take records keeps the decoder from reporting idle.

Limitations
-----------

* The base table is kept from one pass to the next while ``br_base`` and the image
  fields are the same, and the first weight job of a command (``wsd_job_t.cmd_first``)
  takes only a table loaded for it: by its own load, or by the preload made while the
  previous command ran its last pass with this command announced as the next (nothing
  runs between the two), so a weight image rewritten in place between two commands is
  never read through a stale table (``wt_reload_*``).
* The state of the sub-blocks other than the cursor valid bits and the epoch (pointers,
  counters, the job register, the load's state) carries no parity: it is control state,
  like the state machines of the other units (errors chapter, Not implemented in this
  release).
* The scale-record queue's depth assumes the scheduler holds at most its input stage,
  tile queue and group queue of tiles between taking a tile and closing its segment; a
  scheduler that holds more only makes the decoder wait (no loss of data), at a cost in
  rate for 1-tile ``gend`` segments.
* In a ``gend`` job of single-tile segments the metadata port carries two reads per
  segment (header and scale words), so the decoder delivers about one segment every two
  cycles there (Throughput); fetching scale records on idle value-port cycles, as the
  column indices are, would remove that limit and was not done (the record is to be
  read through the metadata port).
* The Sensor-hub decoder is above the 50,000 cells of a unit layout on the project's
  machine (Area). What is left is storage that must stay flip-flops (the metadata buffers
  and value slots: the head entry is read whole and its words are written from up to three
  ports in one cycle; the tile queue: up to ``WSD_TPC`` tiles written and read per cycle,
  a pushed tile offered the next cycle) with its parity trees, and the per-tile value cut.
  Smaller arrays that are written and read once per cycle (segment queue 2 x 176 bits,
  read-tag queues, owner queues) stay ``ri_fifo`` flip-flops: in a one-cycle-read RAM
  wrapper they would need a bypass entry and a select beside the flop rows the wrapper
  keeps below its threshold, which adds cells; as ``FORCE_MACRO`` register files they
  would be macros of 32 words used for 2 to 8. Not tried for lack of time: a serial
  product for the pass's scale base (``ri_wsd_sadr``), and the tile queue holding bundles
  (the window and tile descriptors, about 370 bits a bundle) with the value cut after it,
  which would remove the window register and about 800 flip-flops but moves the cut onto
  the tile output path and pops tiles of two bundles in one cycle.
* Module sizes (non-blank, non-comment lines before the assertions, declarations
  included): ``ri_wsd_walker`` 550, ``ri_wsd_bload`` 375 (this version, with the table
  halves and the preload); the other modules as listed before: ``ri_wsd_top`` 489,
  ``ri_wsd_val`` 451, ``ri_wsd_meta`` 448, ``ri_wsd_tdec`` 353; every module is within
  the house limit of about 600.
* Pointers are read one word per pointer (two for a straddling one), not a whole word
  for every pointer it holds: at Vision-inference a word holds four pointers, so the
  pointer reads of a pass could be a quarter; with the first-column reads (one per
  non-empty block row) on the same port the load would then take about ``1.25 x
  br_cnt`` port cycles instead of about ``2 x br_cnt``. Not done: it needs up to four
  pointer checks, base writes and column requests per returned word (a banked base
  table or a pointer buffer with its own parity). The preload hides the load of a
  command's first pass when it follows an overlapping command; other passes and other
  commands pay it.
