Weight stream decoder
=====================

``ri_wsd_top`` turns weight jobs into the tile stream of the bitmap scheduler. For each
pass entry ``e`` in ``br_lo .. br_hi`` of a job it streams the stored tiles of block row
``br_base + e`` whose column lies in ``[kc0, kc0 + KS)`` (``KS`` = ``kslice_cols``: 16
Vision-inference, 4 Sensor-hub), checks every header, column index and pointer it reads
(the format checks of the data formats chapter) and delivers up to ``WSD_TPC`` tiles per
cycle. Sub-blocks, one file each in ``rtl/wsd``:

============== ==========================================================================
module         function
============== ==========================================================================
ri_wsd_pkg     local types: segment, cursor write-back, bundle tile, load tag, check report
ri_wsd_walker  job intake, base-table load and pointer checks, cursor tables, entry walk
ri_wsd_meta    metadata fetch: NMB segment buffers, metadata port, read tags, flush drop
ri_wsd_tdec    tile decoder: header and column extraction, tile checks, bundles, write-back
ri_wsd_val     value fetch on both value ports, realignment, per-tile values and poison
ri_wsd_tq      tile queue, 8 tiles, up to ``WSD_TPC`` pushed and popped per cycle
============== ==========================================================================

Tile fields
-----------

``tile_t`` as in ``ri_pkg``: ``pattern`` and ``count`` from the header, ``tcol`` the
column minus ``kc0``, ``entry = e``, ``seg_last`` on the last tile of a segment,
``buf_id`` and ``bank`` from the job on every tile, ``job_last`` and ``pg_last`` (the
job's ``pg_last``) on the last tile of the job's last segment (entry ``br_hi``). When that
segment is empty the markers ride on a null tile (``count = 0``, pattern 0, entry
``br_hi``, ``seg_last = 1``). ``vals[j]`` is the ``j``-th non-zero (INT8 in bits
``[7:0]``, upper bits zero; BF16 two bytes little-endian), entries beyond ``count`` are
zero. ``poison`` is set when any value byte of the tile came from a poisoned 64-bit
sub-word. A segment with no tile produces nothing and reads nothing.

Pipeline
--------

=========== ============================================================================
stage       action
=========== ============================================================================
J           job register; ``pg_first`` (or a new base table) clears the cursor valid bits
            and toggles the epoch in the cycle the job is taken
W1          cursor tables read at entry ``e`` (base, first column, working); one entry per
            cycle; an entry with a segment still in flight waits (hazard list)
W2          base or working cursor selected by the entry's valid bit; segment test
            ``tile < tile_end`` and ``ncol < kc0 + KS``; segment or null segment queued
SEG         segment queue (4)
M           segment takes a metadata buffer (4); its header and column words are read
            one per cycle on the metadata port
D           tile decoder on the oldest complete buffer: up to ``WSD_TPC`` tiles, checks,
            bundle out, cursor write-back at the segment end
V           bundle takes a value slot (8); its words are read on both value ports
F2          oldest complete slot: words shifted to the bundle's first byte (32-byte window)
F3          values cut per tile, poison ORed; tiles pushed to the tile queue
TQ          tile queue (8), bundle of up to ``WSD_TPC`` prefix-valid tiles
=========== ============================================================================

Latency from a job to its first tile is about 12 cycles plus the read latency twice
(metadata, then values) when the base table is loaded; a base-table load adds its own
cost once per pass (below).

Cursor scheme
-------------

Two tables in ``ri_ram_1r1w`` wrappers hold one entry per pass entry (``acc_entries``:
128 / 32):

* base table: ``{first tile, first value offset, end tile, end value offset}`` from
  pointers ``b`` and ``b+1``, and (separate RAM) the first column index of the block row;
* working table: ``{tile, value offset, next column}`` written at the end of every
  segment: the first tile not streamed yet, its value offset and its column index (read
  as the column that ended the segment, so an empty segment is recognised without a read).

A flop per entry says whether the working cursor belongs to the current pixel group. All
bits are cleared in the cycle a ``pg_first`` job is taken, so the first job of a pixel
group reads the base cursor with no extra cycle. Write-backs carry the epoch (one bit,
toggled at each clear) of the job that read the cursor; a write-back of an older epoch
(a segment of the previous pixel group still draining) writes the RAM but does not set
the valid bit. An entry is read again only after its previous segment has been written
back: the walker keeps the entries of the segments between W2 and the write-back (at most
8) and stalls W1 on a match. Jobs that cover few entries (depthwise) can meet this
hazard; jobs covering many entries never do.

The base table is loaded when a job's ``br_base`` differs from the loaded one, or the
image (``wt_ptr_base``, ``wt_tiles``, ``wt_val_bytes``) differs, or after a flush. The
load waits until every segment in flight is written back, then reads each pointer of
the pass as two 4-byte halves (one read per cycle; the image base is only 4-byte
aligned, so a pointer may straddle words), then the first column index of every
non-empty block row (one read per cycle). The cost is about ``3 x br_cnt`` cycles per
pass (about 400 cycles for 128 entries, 100 for 32), paid once per pass. The
load owns the metadata port while it runs.

Read scheduling
---------------

Metadata: a segment reads the header words of its first ``L = min(KS, tiles left in the
row)`` tiles and the column words of tiles 2 .. ``L + 1`` (the last one only while it
exists in the block row): the column that ends the segment is the next segment's cursor.
Word counts come from the low address bits, so a segment needs at most ``HW`` header
words and ``CW`` column words (3 and 2 in both configurations); each word is read once
and every header or column index in it is used. The words land in the segment's buffer
in read order, while earlier segments are decoded; four buffers hide the read latency
and let the next segments' metadata be fetched while the current one streams.

Values: the tile decoder cuts a segment into bundles of at most ``WSD_TPC`` tiles whose
value bytes fit a 32-byte window (two dense INT8 tiles, or one dense BF16 tile). A bundle
reads the ``NVW`` words covering its bytes (2 Vision-inference, 5 Sensor-hub), word ``w``
on value port ``w mod 2``, so a bundle of two dense tiles is fetched in one cycle. Each
port keeps its requests in order with its own tag queue; a request that is not accepted
stays offered unchanged. The bundle's slot is reserved before any of its reads is
issued, so responses (no backpressure) always have room.

Both read paths count their outstanding reads. ``i_flush`` turns that count into a drop
count (including a read accepted in the flush cycle); the responses of those reads are
discarded as they return.

Format checks
-------------

Reported on ``o_err`` with class ``ERR_FORMAT``, source ``SRC_WSD``, ``info =
{block row [31:16], tile position in the block row [15:4], check [3:0]}`` and ``addr``
the scratchpad byte address of the item (header, column index or pointer). The first
failure stops the decoder: no new reads start, no tile is delivered, and nothing moves
until ``i_flush``. Tiles of the stream before the failing one have been delivered.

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
                          offset after it != end offset); header address for POISON of the
                          header, POPCOUNT, ZERO_COUNT and VAL_BYTES, column address otherwise
column ending a segment   POISON, COL_RANGE; it is read with the segment, so it is checked
                          before the next K-slice streams it
cursor (walk)             COL_ORDER when the next tile of a row lies before the job's K-slice:
                          an earlier job did not stream it (a depthwise image with a tile off
                          the block diagonal); column address, its position
========================= ====================================================================

A poisoned pointer, header or column index cannot be trusted and fails the command
(POISON); poisoned values only set ``tile.poison``.

Throughput
----------

Per cycle the decoder examines ``WSD_TPC + 1`` segment positions, delivers up to
``WSD_TPC`` tiles and sees the tile that ends the segment in the same cycle, so segments
follow each other without a gap across block rows. A dense INT8 segment of 16 tiles is
eight bundles of two tiles (32 values) in eight cycles; it needs at most five metadata
words and 16 value words (two per cycle), both within the ports' rates, so the decoder
sustains two dense tiles per cycle. The tile queue holds 8 tiles (at least four ahead).
Sparse tiles (about 8 non-zeros) go up to four per bundle; there the metadata port is
the limit: a 16-tile segment needs four to five metadata words, about 3.3 tiles per cycle.

Measured on a designer's bench (random images, fixed-latency scratchpad model, not part
of the repository): Vision-inference dense 2.00 tiles/cycle; every tile present with
random patterns 3.2 tiles/cycle; 90 % of tiles present with 20-30 % backpressure on the
ports and the tile output 1.95-2.15 tiles/cycle. Sensor-hub (one 64-bit word per port)
dense 1.0 tile/cycle, above the four values per cycle its array takes. The same bench
checked every tile field and value against a model of the segment rules, each format
check with its report, mid-stream flushes, passes with several base tables and
depthwise-like jobs on entry sub-ranges, on both configurations. It is not a substitute
for the verification plan's tests.

Timing
------

The tile decoder is the deepest stage: header and column extraction (24:1 and 32:1
selects), popcount, the check chain and the byte prefix sums feed the position update
in one cycle. It has not been synthesized yet; if it misses 400 MHz, the extraction
moves into a stage of its own fed by the next position (the position advance is known
one cycle ahead except at a segment end).

Assertions
----------

Segment queue and in-flight list never overflow; every write-back matches the oldest
segment in flight; walk and base-table load never overlap; no segment is decoded while
the load owns the port; every response has a tag; a request not accepted stays offered
and unchanged (all three ports); segment buffers and value slots hold every word a
segment or bundle needs; position 0 of a segment is in the segment; bundles fit the
value window and are prefix-valid; the decoder progresses when no check fails; the tile
bundle is prefix-valid; ``o_err`` is a single pulse; no tile is delivered after a failed
check.

Limitations
-----------

* The base table is reused when a new command has the same ``br_base`` and the same image
  base and sizes; a command whose image was rewritten in place between two such commands
  needs a flush in between (or the ``pass_first`` job bit requested from the package).
* The segment queue, the read-tag queues and the tile queue carry no parity.
* BF16 values are cut from the window, but the BF16 slot packing of the bitmap scheduler
  is not implemented, so BF16 jobs are not used yet.
