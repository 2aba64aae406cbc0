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

Pipeline timing
---------------

Cycle ``t0`` is the bitmap scheduler's issue of a group. The activation window's select
stage registers the selected activations at ``t0 + AWIN_SEL_LAT``; the MAC array takes
``MAC_LAT`` stages; the bitmap scheduler's delay lines present the weights to the array
at ``t0 + AWIN_SEL_LAT`` and the row tags and group information to the accumulator at
``t0 + AWIN_SEL_LAT + MAC_LAT``, aligned with the products (the reference's M-dly and
A-dly delay stages, chapter 7.10.5 of "Acceleration of Engineering & Scientific
Applications using Trivial Operand Processing"). Nothing downstream of the issue stage
stalls: the accumulator accepts one group every cycle in INT8 mode.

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
