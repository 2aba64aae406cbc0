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
ri_wsd_meta    metadata fetch: NMB segment buffers, header and column issue, read tags,
               flush drop
ri_wsd_tdec    tile decoder: header and column extraction, tile checks, bundles, write-back
ri_wsd_val     value fetch on both value ports, carried word, realignment, per-tile values
               and poison
ri_wsd_rdmux   value-port sharing: value reads first, column reads on idle port cycles,
               response routing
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
M           segment takes a metadata buffer (4); its header words are read one per
            cycle on the metadata port, its column words one per cycle on a value port
            the value fetch leaves idle
D           tile decoder on the oldest complete buffer: up to ``WSD_TPC`` tiles, checks,
            bundle out, cursor write-back at the segment end
V           bundle takes a value slot (8); its words are read on both value ports, except
            a first word it shares with the previous bundle of its segment
F2          oldest complete slot: words shifted to the bundle's first byte (value window
            of ``VWIN = 16 x WSD_TPC`` bytes: 64 Vision-inference, 32 Sensor-hub)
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
and every header or column index in it is used. Two issue pointers walk the buffers in
order: header words go on the metadata port (which the base-table load owns while it
runs), column words on a value port (below), so a segment's header and column reads
overlap and a segment of five metadata words takes three cycles of the metadata port.
The words land in the segment's buffer as they return, while earlier segments are
decoded; four buffers hide the read latency and let the next segments' metadata be
fetched while the current one streams. The buffer is complete when both pointers have
passed it and every word has returned.

Values: the tile decoder cuts a segment into bundles of at most ``WSD_TPC`` tiles whose
value bytes fit the ``VWIN``-byte window (``WSD_TPC`` dense INT8 tiles, so an INT8 bundle
always holds ``WSD_TPC`` tiles unless the segment ends; two dense BF16 tiles at
Vision-inference). A bundle covers ``NVW`` words at most (3 Vision-inference, 5
Sensor-hub). The bundles of a segment are contiguous in the value array, so a bundle
that continues the previous one of its segment (``cont``) from the middle of a word
shares that word with it: the word is not read again but taken from the carry register,
which holds the last word of the slot that left the window stage last (slots leave in
order). Each value word of a segment is therefore read once. The words a bundle does read
(its fresh words) alternate between the value ports, the first on port 0, so a bundle of
four dense INT8 tiles that continues its segment is fetched in one cycle. Each port keeps
its requests in order with its own tag queue; a request that is not accepted stays
offered unchanged. The bundle's slot is reserved before any of its reads is issued, so
responses (no backpressure) always have room.

Value-port sharing (``ri_wsd_rdmux``): a value read always has the port it asks for; a
column read takes a port without a value read (port 1 first, since every bundle's first
fresh word is on port 0). A request offered to the scratchpad and not accepted stays on
its port, unchanged, until it is accepted, and holds off the other requester of that
port. Each port keeps the owner and column tag of its accepted reads in order and
routes each response back to the value fetch or, with its tag, to the metadata buffer.
These owner queues are not flushed: every accepted read returns.

Every read path counts its outstanding reads. ``i_flush`` turns that count into a drop
count (including a read accepted in the flush cycle); the responses of those reads are
discarded as they return. Column reads return on two ports, so none is issued after a
flush until the column drop count is zero; every column response seen while it is
non-zero is then one of the earlier reads.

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
tiles (at least four ahead).

Measured by the top-level performance test (``perf_conv1x1_v``: 1x1 convolution, 256
input and 128 output channels, 256 pixels, operands in the scratchpad, seed 27):
dense INT8 16743 cycles (97.9 % of 512 MACs per cycle), the same layer with 50 % random
weight zeros 9877 cycles (59.0 % of the dense cycles; the requirement is at most 60 %).
Counters in an instrumented copy of the design (not part of the repository) showed, for
the sparse layer, a group issued in 9328 of the 9655 cycles the decoder or scheduler was
busy; about 136 of the others are the base-table load and the first reads, as in the
dense layer. Sensor-hub throughput was not measured (32-byte value window, up to 5 words
a bundle).

Timing
------

The tile decoder is the deepest stage: header and column extraction (24:1 and 32:1
selects), popcount, the check chain and the byte prefix sums feed the position update
in one cycle. It has not been synthesized yet; if it misses 400 MHz, the extraction
moves into a stage of its own fed by the next position (the position advance is known
one cycle ahead except at a segment end). The value stage cuts each tile from a 64-byte
window (a 64:1 byte select per value byte) after a 32:1 byte shift of three words. The
value-port sharing adds a port choice and a 2:1 address select between the requesters
and the scratchpad, and an AND on the way back of the scratchpad's combinational ready;
its own decisions come from registered state and the two requests. None of this has
been synthesized yet either.

Assertions
----------

Segment queue and in-flight list never overflow; every write-back matches the oldest
segment in flight; walk and base-table load never overlap; no segment is decoded while
the load owns the port; every response has a tag (or, on a shared value port, an
owner); a request not accepted stays offered and unchanged (every requester, the column
reads, and the three scratchpad ports after the sharing); a value port is given to one
requester per cycle and the column read to one port; segment buffers and value slots
hold every word a segment or bundle needs; header and column responses land inside their
buffer, and two column responses of a cycle are different words; the column read count
stays in range; a carried value word is the word the bundle starts in; position 0 of a
segment is in the segment; bundles fit the value window and are prefix-valid; the
decoder progresses when no check fails; the tile bundle is prefix-valid; ``o_err`` is a
single pulse; no tile is delivered after a failed check.

Limitations
-----------

* The base table is reused when a new command has the same ``br_base`` and the same image
  base and sizes; a command whose image was rewritten in place between two such commands
  needs a flush in between (or the ``pass_first`` job bit requested from the package).
* The segment queue, the read-tag queues and the tile queue carry no parity.
* BF16 values are cut from the window, but the BF16 slot packing of the bitmap scheduler
  is not implemented, so BF16 jobs are not used yet.
