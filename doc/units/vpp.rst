Vector post-processor
=====================

``ri_vpp_top`` turns the accumulators of a full bank into INT8 outputs in the scratchpad.
Sub-blocks, one file each in ``rtl/vpp``:

============ ============================================================================
module       function
============ ============================================================================
ri_vpp_ctrl  job sequencing, drain requests, two-entry buffer, row issue, write credits
ri_vpp_param parameter record prefetch through the scratchpad read port
ri_vpp_addr  output address of each pixel of the job
ri_vpp_pipe  row pipeline: control fields and parameters beside ``NUM_LANES`` lanes
ri_vpp_lane  one lane: bias, 32 x 32 multiply, rounding shift, zero point, activation
ri_vpp_xpose transpose buffer and the write port
============ ============================================================================

Job flow
--------

A job (``vpp_job_t``) is accepted when the unit is idle. Acceptance starts, in parallel,
the parameter prefetch of channels ``ch0 .. min(ch0 + 4*nent, out_c) - 1`` and the
pixel address computation. When ``i_bank_full[bank]`` is set the controller drains
entries ``0 .. nent-1`` into a two-entry buffer: a request is made only while the
requests in flight plus the entries held are fewer than two, so a response
(``ACC_DRAIN_LAT`` cycles later, no back-pressure) always has a free slot. Rows are issued
from the buffer one per cycle: row ``r`` of entry ``e`` is channel ``m = ch0 + 4e + r``;
a row with ``m >= out_c`` is a bubble. A row waits for its parameter record and for the
write credits of the pixels whose output word it completes. After the last row of the
last entry is issued the bank is released (``o_bank_release`` one cycle later, with the
job's bank). ``o_job_done`` pulses once the lane pipeline and the transpose buffer are
empty, that is after the job's last write was accepted; the next job is accepted after
that.

Throughput: one row of ``NUM_LANES`` outputs per cycle. Measured in a private check on
Vision-inference without write back-pressure: a pass of 128 entries (512 rows) takes 539
cycles from job acceptance to the bank release (27 cycles of parameter latency, address
set-up and drain latency). Between jobs the unit adds the pipeline depth and the last
writes (about 12 + ``NUM_LANES`` cycles), far below the array's time for a pixel group.
Sensor-hub's 64-bit read port needs two words per record, so it issues at most one row
every two cycles, still above the array's rate.

Parameter prefetch
------------------

Records are 16 bytes at ``param_base + 16*m`` (16-byte aligned). The prefetcher reads the
words spanned by the job's records in address order as fast as the read port accepts,
limited by a credit: reads in flight plus words held never exceed the four-word response
FIFO, because responses cannot be back-pressured. Vision-inference (256-bit words) takes
two records per word, starting at the slot given by address bit 4; Sensor-hub (64-bit
words) assembles a record from two words. A record is poisoned when either of its
sub-words was returned poisoned; the poison is ORed into every output of that channel.

Pixel addresses
---------------

Pixel ``p`` of the job is the ``p``-th pixel in raster order from ``(oy0, ox0)``, wrapping
at ``out_w``. ``ri_vpp_addr`` registers ``oy0 * out_row_pitch`` and
``ox0 * out_pix_pitch`` (one multiply stage, truncated to the address width), forms
``out_base + oy0*out_row_pitch + ch0 + ox0*out_pix_pitch`` in the next two cycles, then one
pixel per cycle by addition: ``+ out_pix_pitch``, or the next row start
``+ out_row_pitch`` when the column wraps. Addresses are ready ``2 + NUM_LANES`` cycles
after acceptance, normally while the bank is still being computed.

Requantization pipeline
-----------------------

Exactly the steps of the numerics chapter (requantization, INT8 output). Parameter fields
travel in the shared row pipeline and reach each lane at the stage that uses them.

======= ==================================================================================
stage   operation (per lane)
======= ==================================================================================
1       ``a = acc + bias`` (32-bit wrap)
2       four 17 x 17 signed partial products of the 16-bit halves of ``a`` and ``mult``
3       middle sum ``a_lo*m_hi + a_hi*m_lo`` and low word of ``t`` with its carry
4       high word: ``t = a * mult`` exact in 64 bits (``|t| <= 2^62``)
5       ``q = t >>> shift``; round bit ``t[shift-1]`` (0 for ``shift = 0``)
6       ``y = clamp(q + round + out_zp, -128, 127)``; ``q`` is first saturated to 12 bits,
        which cannot change the result
7       residual add (reserved stage, a register this release)
8       activation: none; ReLU ``max(y, out_zp)``; clipped ReLU ``min(max(y, lo), hi)``
======= ==================================================================================

``(t + 2^(s-1)) >> s`` equals ``(t >> s) + t[s-1]``, so rounding needs no 65-bit add and
cannot overflow. Each stage holds at most one 16 x 16 class multiply or two 32-bit adds.
The PWL table and residual add are not built in this release (the command processor
rejects such descriptors; an assertion flags ``act = PWL``); their place is stage 7 and
stage 8.

Transpose buffer
----------------

A row carries one channel for all pixels, while the output keeps each pixel's channels
as consecutive bytes (HWC). Per pixel the buffer has a gather register (word data, byte
strobes, poison per 64-bit sub-word, byte-lane and word-address counters) and a pending
register. Each row's byte goes to byte lane ``address mod WORD_BITS/8`` of the pixel's
word (on the job's first row the lane and word come from the pixel address). The word
completes at its last byte lane, or at the job's last row (a partial word); it then moves
to the pending register and gathering continues in the next word.

Write credits: each pixel has one credit, its free pending register. The controller
tracks every pixel's byte lane at issue time, knows which rows complete which pixels'
words, and issues a completing row only when all those pixels hold their credit; it is
returned when the pending word moves to the output register. A completed word therefore
never finds its pending register occupied (asserted) and the pipeline never stalls. With
every pixel completing together once per ``WORD_BITS/8`` rows and ``NUM_LANES`` pending
words draining one per cycle, credits cost no throughput while the write port keeps up.

Write port: the output register holds one word (address, data, byte strobes, poison per
sub-word) stable until ``i_wr_ready``; the lowest-numbered pending pixel is loaded next.
Strobes are one contiguous non-empty byte range (asserted). ``o_wr_poison[j]`` is set when
any byte written in sub-word ``j`` is poisoned; ``o_poison_cnt`` is the number of poisoned
sub-words of the write accepted in that cycle (the command processor adds it up).

Flush and idle
--------------

``i_flush`` abandons the job: the controller returns to idle, the entry buffer, credits,
pipeline, pending words and output register are dropped (a write not yet accepted is
withdrawn), and nothing is released: the accumulator's own flush returns both banks to the
allocated state. Parameter responses still in flight are counted and discarded as they
arrive; ``o_idle`` stays low until the last one. ``o_idle`` is high when no job, read,
row or write is in flight. ``o_err`` reports nothing in this release.

Assertions
----------

Job handshake held until accepted and job fields in range; drain and release only of a
full bank; drain response exactly ``ACC_DRAIN_LAT`` cycles after its request and only
into a free buffer slot; read request stable until accepted; no parameter response
without a request or FIFO room; credit returned only for a pixel that spent it; no
completion over an occupied pending register; the issue-time completion flags agree with
the gathered byte lanes; write stable until accepted; strobes contiguous and non-empty;
at most one pending word taken per cycle; INT8, non-residual layers only.

Pooling reader interface
------------------------

``ri_vpp_pool`` produces the values of a pool job (numerics chapter, Pooling) for the
controller, in place of the accumulator drain. Ports, all on ``i_clk``:

* ``i_layer`` (``layer_t``, level), ``i_flush`` (pulse: drop the job and every request;
  responses still in flight are counted and dropped), ``o_idle`` (level).
* Start: ``i_start`` (pulse) with ``i_job`` (``vpp_job_t`` with ``pool`` set), given by
  the controller when it accepts the job.
* Values: ``o_ent_valid``, ``i_ent_ready`` (valid/ready), ``o_ent_data [4][L][32]``,
  ``o_ent_poison [4][L]``: entries ``e = 0 .. nent-1`` in order, entry ``e`` row ``r``
  lane ``p`` is channel ``ch0 + 4e + r`` of pixel ``p`` of the group (rows with a
  channel at or above ``out_c`` and lanes at or above ``npix`` are don't-care). INT8
  values are INT32 (max sign-extended, or the sum); BF16 values are binary32 (``bf2f``
  of the max, or the ``fadd`` sum). A value is poisoned when any element read for it
  came from a poisoned sub-word.
* Scratchpad reads through the post-processor's read port: ``o_rd_valid``,
  ``i_rd_ready``, ``o_rd_addr [WA]`` (word address, held until accepted); responses
  ``i_rd_rsp_valid``, ``i_rd_rsp_data [WB]``, ``i_rd_rsp_poison [NSUB]`` exactly
  ``SPM_RD_LAT`` cycles after acceptance, in order, without back-pressure: the reader
  reserves room for every response before it requests.
