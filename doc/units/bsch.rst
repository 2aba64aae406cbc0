Bitmap scheduler
================

``ri_bsch_top`` turns the tile stream into slot groups: ``NUM_SLOTS`` weight slots per
cycle (32 Vision-inference, 4 Sensor-hub), each with its value, poison, row tag and window
column, issued to the activation window, the MAC array and the accumulator with the
delays of their pipelines. It follows the bitmap scheduler and the bitmap-controlled
datapath of "Acceleration of Engineering & Scientific Applications using Trivial Operand
Processing", chapters 7.10.2 and 7.10.5: priority encoders compact each tile's non-zeros,
and delay registers (M-dly, A-dly) keep the selects beside the data. Sub-blocks, one file
each in ``rtl/bsch``:

============== ==========================================================================
module         function
============== ==========================================================================
ri_bsch_pkg    local types: packer tile record, slot
ri_bsch_penc   priority encoder of one tile (element index of each non-zero)
ri_bsch_pack   encoders, tile queue, decision stage, slot select stage
ri_bsch_dly    delay line, valid reset and cleared by flush, data with enables
ri_bsch_top    group queue (parity), issue register, window barrier, delay lines
============== ==========================================================================

Priority encoders
-----------------

Element ``e = 4r + c`` of a tile is present when pattern bit ``15 - e`` is set; its values
are stored in ascending ``e``. The encoder computes, for every element, the number of
present elements below it (a prefix count) and scatters ``e`` to that position, so output
``j`` is the element index of the ``j``-th non-zero: row tag ``r = elem[j][3:2]``, window
column ``4 * tcol + elem[j][1:0]``. All 2^16 patterns are legal; the count is the
encoder's, and an assertion compares it with the tile's count.

Slot packing
------------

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
``s`` (a 16:1 select per tile and an OR over the ``H`` tiles, the ranges being disjoint);
slots filled in earlier cycles of an open group are kept. The group's information
(``buf_id``, ``bank``, ``entry`` from its tiles, ``job_last``/``pg_last`` from the
``seg_last`` tile taken in the closing cycle, ``dtype`` from the layer, ``marker`` when
no slot is valid) goes with it; its slots are valid as a prefix.

Pipeline
--------

========= ==============================================================================
stage     action
========= ==============================================================================
I         tile bundle registered; one priority encoder per tile; tiles written to the
          tile queue (``TD`` = 16 / 8 tiles). ``o_tile_ready`` when the queue has room
          for the tiles in stage I and a full bundle
A         decision on the ``H`` oldest tiles, one group per cycle at most
B         slot select and merge; a closing group is pushed to the group queue
GQ        group queue, 4 entries with parity; stage A runs only while the queue can take
          two more groups (one in B, one decided now)
t0        issue register: ``o_sel_*`` to the window
t0+1      ``o_mac_*`` (``AWIN_SEL_LAT`` = 1 delay stage, the M-dly line)
t0+4      ``o_acc_*`` (``AWIN_SEL_LAT + MAC_LAT`` = 4 delay stages, the A-dly line)
========= ==============================================================================

Latency from a tile on the port to its group at t0 is five cycles when the window buffer
is full and the group closes in the tile's cycle. Nothing after the issue register stalls.

Issue
-----

The oldest group issues when ``i_win_full[buf_id]`` is set. After the group marked
``job_last`` of a buffer issues, no further group of that buffer issues until the window
has dropped ``i_win_full`` for it (it releases the buffer when the marker passes its
select stage and sets the bit again when the next fill is complete), so a late release
can never let the next job's groups read the old buffer. Marker groups issue under the
same rule, since they release the buffer. ``o_nz_slots`` is the number of valid slots
issued at t0 (0 in other cycles and for marker groups). ``o_mac_slot_valid`` and
``o_acc_slot_valid`` are forced to zero outside their valid cycles.

A parity error on a group popped from the group queue is reported on ``o_err`` as
``ERR_FIFO_CTRL`` from ``SRC_BSCH`` (``info`` = the group's entry); the group still issues
and the command is aborted by the command processor. No other error is detected here.

Throughput
----------

One group per cycle is the ceiling. Dense tiles (16 non-zeros) fill a 32-slot group from
two tiles, so two tiles per cycle give a full group every cycle. Tiles with about 8
non-zeros need four to five tiles per group (one of them split); ``H = 6`` covers that,
and the queue of 16 keeps enough tiles ahead at four tiles per cycle. A group closes at
the segment end with fewer slots, so the group count of a segment is
``ceil(non-zeros / NUM_SLOTS)``.

Measured on a designer's bench (random segments of 16 tile columns, model of the grouping
rule checking every group, slot, row tag, window column, value, poison and marker, and
the M-dly / A-dly alignment; not part of the repository): Vision-inference, tiles fed at
four per cycle, dense 1.00 group per cycle, 50 % random patterns 0.97 groups per cycle (the
rest are cycles where the six oldest tiles hold fewer than 32 non-zeros of the segment);
Sensor-hub 1.00 group per cycle in both cases. With up to 80 % of the cycles delivering
fewer tiles the grouping stays identical to the model.

Assertions
----------

Tile bundle prefix-valid; encoder count equals the tile count; tile queue and group queue
never overflow; stage A decides only with room for its group; the open group is never
full; the split offset is below the tile's count; one group per cycle at the select stage;
slots valid as a prefix; marker groups have no valid slot and every other group has one;
no issue without ``i_win_full`` of the group's buffer; weights at ``t0 + AWIN_SEL_LAT``
and row tags and group at ``t0 + AWIN_SEL_LAT + MAC_LAT`` equal what was issued at t0
(delay line alignment, also checked inside each delay line); only INT8 groups issue.

Limitations
-----------

* BF16 slot packing (quads, two per group) is not implemented; ``dtype`` travels with the
  groups and an assertion flags a BF16 group.
* The tile queue carries no parity; the group queue does.
* The FP32 accumulate spacing (two updates of one accumulator closer than the FP32 adder
  latency) belongs to BF16 and is not implemented.
