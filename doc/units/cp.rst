Command processor (ri_cp_top)
=============================

The command processor fetches descriptors from the ring in external memory, holds them in
a parity-protected queue, checks and decodes the next command while the current one runs,
executes the commands in queue order (DMA commands as DMA tasks, compute commands as
bands of the loop nest of the dataflow chapter, streamed through scratchpad buffers with
``ext_io``), one at a time except that a resident compute command may start while the
previous resident compute command's last banks drain (dataflow chapter, Command
overlap), handles errors and aborts, and writes one completion record per descriptor, in
ring order, after every write of the command has its response.

Submodules
----------

================ ===================================================================
module           function
================ ===================================================================
ri_cp_pkg        queue entry, checked-command struct, DESC ``err_info`` codes
ri_cp_chk_pkg    tables of the descriptor check: failing-check flags in check order,
                 reserved-bit masks, the FP8 fields of word 0
ri_cp_fetch      ring fetch: read bursts, beat assembly, queue push
ri_cp_dq         descriptor queue: 1R1W RAM, parity per 32 bits, injection, head register
ri_cp_check      descriptor checks and layer decode (two ri_cp_mul instances)
ri_cp_check_int4 INT4-weight checks 0x70..0x73 and the scale table range (one
                 ri_cp_mul instance)
ri_cp_mul        sequential shift-add multiplier, one multiplier bit per cycle
ri_cp_exec       execution sequencer: dispatch, overlap, DMA command tasks, abort
                 sequence, fatal errors, layer and task registers, record hand-over
ri_cp_rec        record state of the front and the back command: event input
                 registers, report sorting, statistics, own reports, the record
ri_cp_ev         event capture of one command (two instances in ri_cp_rec): precedence,
                 classification by the abort policy, first-error capture
ri_cp_err        own error reports (one per cycle, none lost), fetch and record response
                 waits (HUNG)
ri_cp_band       band sequencer: band load tasks, bands to the nest, band store tasks,
                 input and output buffer states, barrier waits
ri_cp_nest       loop nest over each band: window fills, weight jobs, post-processor
                 jobs, band completion, last-pass flag
ri_cp_nest_jobq  job queues of the nest: fill, weight-job and post-processor job FIFOs,
                 their parity and injection, bank barrier, group and job counts, hold of
                 a later command's post-processor jobs
ri_cp_nest_slice weight-job fields of a K-slice: last flag, depthwise block-row range,
                 INT4 group end, group index and group union
ri_cp_cpl        completion record writer, consumer index, done / command-error events
================ ===================================================================

Data flows fetch -> queue -> check -> exec; exec drives the layer, starts the band
sequencer and the nest, offers a DMA command's task, and hands records to the writer. The
load task port carries a DMA load command's task or the band loads, the store task port a
DMA store command's task or the band stores (one command runs at a time, so each port has
one source at a time; the multiplexers in ``ri_cp_top`` select registered offers). The
check of command ``i+1`` overlaps the execution of command ``i``; the record write of
command ``i`` overlaps the execution of command ``i+1``. DMA tasks never overlap another
command, so each task port still has one source at a time.

Ring fetch (ri_cp_fetch)
------------------------

While ``CTRL.ENABLE`` is set, no fatal error is pending, the fetch index differs from
``RING_PROD`` and the queue has room, the fetch offers a read of descriptor slot
``index mod 2^RING_SIZE`` at ``RING_BASE + 64*slot`` (``RING_BASE`` bits [5:0] are taken
as zero), ``64 / (WORD_BITS/8)`` beats in one INCR burst (2 beats Vision-inference, 8
Sensor-hub). Room is ``DQ_DEPTH - (entries held + fetches in flight)``: a fetch reserves
its queue entry when its address is generated, so several fetches are outstanding at
once (up to the whole queue), ``r_ready`` is always high and a response never waits.
Read data of the fetch ID returns in order; the beats of one descriptor are collected in
an assembly register and the entry is pushed in the cycle of its last beat. An entry is
flagged ``bus_err`` when any beat had SLVERR or DECERR and ``poison`` when any beat was
poisoned. The fetch index starts at 0 after reset and advances by one per issued fetch.
Prefetching continues while the queue is stopped after an error; it stops after a fatal
error (outstanding responses are still accepted).

Descriptor queue (ri_cp_dq)
---------------------------

``DQ_DEPTH`` entries (16 / 4) in a ``ri_ram_1r1w`` of 531 bits: the 512 descriptor bits,
the two fetch flags and 17 even-parity bits (one per descriptor word, one for the flags,
computed with ``ri_parity``). The RAM is macros in both configurations
(``FORCE_MACRO``): nine ``fakeregfile_64x64`` side by side, of which Sensor-hub uses four
words (Area). The head is the RAM's read data, not a copy of it: a read is issued only
into an empty or popped head (one read in flight), the data arrive the cycle after the
read and the RAM holds them until its next read, so the head is stable from the cycle
``o_pop_valid`` rises until the pop. ``o_pop_valid`` rises one cycle after the data
arrive (the cycle a head register would have taken them), so the head is presented
first-word fall-through three cycles after its push, and the parity is checked on the
read data. The descriptor check uses the head only while it is valid (from CK_DEC to
CK_OUT, which pops it). A head that fails its check is never decoded: the check module
stops and raises a fatal error ``ERR_DQ_PARITY`` (``o_evt.fatal``, ``o_sts.fatal``), no
command is issued afterwards, responses in flight are still accepted.

Injection: while ``INJ_CTRL`` is armed with target ``INJ_DQ``, the next queue write (every
write when ``INJ_EVERY``) is stored with ``inj_mask`` applied after the parity was
computed: mask bits 0..63 flip descriptor bits 0..63 (words 0 and 1), mask bits 64..72
flip the parity bits of descriptor words 0..8. ``o_evt.inj_done`` pulses for a single
shot. After a single shot no further write is flipped until the arm bit has been seen
low, so the register-file clearing delay cannot cause a second injection. An odd number
of flipped bits in one parity group is detected; an even number in one group is not.

Descriptor check (ri_cp_check)
------------------------------

FSM states: ``CK_IDLE`` (wait for a head and a free result register), ``CK_DEC`` (field
checks and small products registered, multipliers started; a compute command with
``ext_io`` also starts the band check), ``CK_MUL`` (17 cycles: 16 multiplier steps;
output-size comparisons and the weight array bases settle through three register stages),
``CK_SUM`` (extent partial sums, counts), ``CK_FIN`` (extent compare), ``CK_BAND``
(compute with ``ext_io`` only: wait until the band check is done), ``CK_OUT`` (first
failing check selected, result written, head popped), ``CK_STOP`` (parity error: stays
until reset). Counted from the first cycle the head is valid with the result register
free (cycle 0) to the first cycle of ``o_cmd_valid``, a command is checked in 22 cycles
(CK_DEC 1, CK_MUL 2..18, CK_SUM 19, CK_FIN 20, CK_OUT 21), a compute command with
``ext_io`` in 40 (CK_BAND 21..38, CK_OUT 39); other commands never enter CK_BAND.
A compute command with ``wt_int4`` takes the same 22 (40 with ``ext_io``): the INT4 checks
add no cycle (below). So does a command with FP8 fields: the FP8 checks are registered in
CK_DEC with the other field checks.

FP8 fields (formats chapter, FP8 layers), compute only: word 0 bits [15:10] as
``ri_pkg::fp8_w0_t``. ``fp8`` (bit 10) and ``out_fp8`` (bit 13) are fields of every compute
command; ``act_e5m2`` and ``wt_e5m2`` (bits 11, 12) only with ``fp8``, ``out_e5m2`` (bit 14)
only with ``out_fp8``, ``e5m2_inf`` (bit 15) only with ``out_fp8`` and ``out_e5m2``
(``ri_cp_chk_pkg::fp8_fields`` takes them out of the word 0 mask). Any other bit of the
six, and each of them in a DMA or pool command, is reserved: ``DCHK_RSVD`` with word 0,
which is reported before every other check. Then, in CK_DEC: 0x78 ``fp8`` with
``dtype = 1``, 0x79 ``fp8`` with ``wt_int4``, 0x7A ``out_fp8`` with ``out_fmt = 1``, right
after 0x03 and before every other check. An accepted FP8 command therefore has
``dtype = 0`` (with ``fp8``) and ``out_fmt = 0`` (with ``out_fp8``): every later check
takes the one-byte element of INT8 (``in_pix_pitch`` at least ``Cp`` bytes, 0x51
``out_pix_pitch == out_c``) and no BF16 alignment check (0x60..0x69) applies.

INT4 weights (ri_cp_check_int4), compute with ``wt_int4`` only (formats chapter, INT4
weights and Scale table). ``G = 32 << wt_gsel`` and ``NG = ceil(K/G)``, computed with a
shift: ``NG = (kc_total + G/4 - 1) >> log2(G/4)`` (``G/4 = 8 << wt_gsel``; ``K = 4*kc_total``
since ``Cp`` is a multiple of 4), ``BR - 1 = (out_c - 1) >> 2``, ``S = 256*scale_base``.
Timing from the check's states:

* CK_DEC: ``wt_gsel > 3`` (0x70) and ``scale_pitch[2:0] != 0`` (0x71) are registered with
  ``S``; a third sequential multiplier (``ri_cp_mul``, 14 x 12 bits, one step per bit of
  ``scale_pitch``) starts ``(BR-1)*scale_pitch`` with the two multipliers of the check;
* CK_MUL: its 12 steps end four cycles before the other two (asserted complete in
  CK_SUM);
* CK_SUM: ``NG`` from the tile-column product ``kc_total`` (a 17-bit add and a four-way
  shift) and ``S + (BR-1)*scale_pitch`` (28 bits) are registered;
* CK_FIN: ``scale_pitch < 8*NG`` (0x72) and the table end ``S + (BR-1)*scale_pitch + 8*NG``
  above the scratchpad size (0x73) are registered with the end (a 28-bit add and a
  compare, beside the DMA extent compare of the same state).

So the four flags are ready in CK_OUT with the others, and the table range
``[S, S + (BR-1)*scale_pitch + 8*NG)`` is held from the cycle after CK_FIN until the next
command's CK_DEC; the band check reads it in its last state (``BD_SUM``, 16 cycles later)
for code 0x5C. No range wraps: every bound is at most 28 bits. Code 0x72 bounds ``NG`` by
511 (``scale_pitch`` is 12 bits, at most 4088 as a multiple of 8), which the weight stream
decoder's group index and scale-record address rely on. The checks use ``kc_total`` after
the range check 0x34, which precedes them, so a wrapped ``kc_total`` is never reported.

Band check (ri_cp_check_band), compute with ``ext_io`` only, started in CK_DEC and done
37 cycles later: ``BD_LOAD`` (round 1 loaded), ``BD_MUL1`` (17 cycles; in its last cycle
the round 1 products are compared and round 2 is loaded), ``BD_MUL2`` (17 cycles),
``BD_SUM`` (residual and scale table overlaps). Four sequential multipliers (``ri_cp_mul``, 20 x 16 bits):

* round 1: ``in_w*in_pix_pitch``, ``out_w*out_pix_pitch``,
  ``min(in_span, in_h)*in_row_pitch``, ``min(band_rows, out_h)*out_row_pitch``;
* round 2: ``band_rows*in_row_pitch``, ``band_rows*out_row_pitch``, ``band_rows*out_w``,
  ``(out_h-1)*out_row_pitch``.

At the start it registers ``in_span = ((band_rows-1) << (stride == 2)) + dil*(kh-1) + 1``,
the buffer-pair ends ``in_buf + 2*in_buf_size`` and ``out_buf + 2*out_buf_size`` (256-byte
units), ``in_buf + in_buf_size``, ``out_buf + out_buf_size``, the parameter end
``param_base + 16*out_c`` (``+ 512`` with ``act = 3``) and ``pad_top*in_row_pitch`` (three
shifted terms). Checks 0x50 and 0x51 come from these registers; 0x54, 0x55, 0x58 and 0x5A
settle during round 1; 0x52, 0x53, 0x56 and 0x57 are compared at its end; 0x59 settles
during round 2 (weight image end ``V + wt_val_bytes``); 0x5B is made in BD_SUM (residual
end ``res_base + (out_h-1)*out_row_pitch + out_w*out_pix_pitch``, two adds), and so is
0x5C with ``wt_int4`` (the scale table range of ri_cp_check_int4, settled since CK_FIN; a
non-empty range, ``NG >= 1``). Range bounds are 40 bits wide, so no sum wraps. Two half-open ranges overlap when each starts below the
other's end; every range compared is non-empty once the earlier checks have passed. The
band fields stay in the band unit's registers and multipliers until its next start, which
follows the hand-over of the command.

The checks are those of the formats chapter, without any divide: the output size is
checked as ``(out-1)*stride <= in + 2*pad - dil*(k-1) - 1 < out*stride`` (stride 1 or 2 is
a shift, ``dil*(k-1)`` a 4 x 3-bit product); the DMA scratchpad extent uses two
sequential 20 x 16-bit products. The BF16 element-alignment checks (0x60..0x69) test
bit 0 of each base and pitch and are registered in CK_DEC with the other field checks,
so they add no cycle to the 22 and 40 above. ``ext_in`` and ``ext_out`` share bit 0 with
``in_base`` and ``out_base`` (the same descriptor words), so ``ext_io`` selects whether
an odd bit 0 reports 0x60 or 0x64 (0x65 or 0x69); a pool command with ``ext_io`` has
already failed 0x03. ``wait_prev`` (word 0 bit 9) is a field for every opcode (the
reserved mask of word 0 is bits [15:10], less the FP8 fields of a compute command); it is
copied into ``cp_cmd_t.wait_prev``. Reserved bits use three masks: DMA; compute and pool, in
which the band fields (words 2, 5, 6, 9, 10, 11, 12 bits [31:20], word 15 [31:16]) are
reserved; compute with ``ext_io``, in which they are fields. A pool command always takes
the compute and pool mask: a band field set on a pool command is ``DCHK_RSVD``, ``ext_io``
alone ``DCHK_EXT_IO``. The INT4 fields are reserved in the compute and pool masks and are
taken out of them by the opcode and ``wt_int4``: ``wt_int4`` (word 1 bit 2) is a field of
a compute command and reserved in a pool command; ``wt_gsel`` (word 1 bits [5:3]),
``scale_base`` (word 13 [31:20]) and ``scale_pitch`` (word 14 [31:20]) are fields only of a
compute command with ``wt_int4`` (with or without ``ext_io``). A pool command with
``wt_int4`` therefore fails ``DCHK_RSVD`` with word 1 (the lowest), whatever its other
INT4 fields hold; a compute command without ``wt_int4`` and a non-zero ``scale_base``
fails it with word 13 unless a lower word also has a reserved bit set. Derived layer
fields:

* ``cp = (in_c + 3) & ~3``; ``br_total = (out_c + 3) >> 2`` (depthwise checks
  ``out_c == in_c``);
* ``kc_total = (kh*kw) * (cp >> 2)`` and ``pix_total = out_h * out_w`` from the two
  sequential multipliers;
* ``wt_hdr_base = wt_base + 8*(br_total+1)``, ``wt_col_base = wt_hdr_base + 4*wt_tiles``,
  ``wt_val_base = (wt_col_base + 2*wt_tiles + 3) & ~3`` (computed in 24 bits; the layer's
  scratchpad addresses are their low 20 bits). The image arrays of an INT4 layer are at
  the same offsets (only the value bytes are packed differently).
* ``wt_int4`` (compute with ``wt_int4`` only), ``gsel = wt_gsel[1:0]``, ``scale_base =
  256*scale_base`` (a byte address) and ``scale_pitch``; all four are zero without
  ``wt_int4`` and for a pool command.
* ``ks_cols``, tile columns per K-slice, for every layer: ``WIN_CH/4`` (16 / 4) with INT8
  or FP8 operands (``dtype = 0``), ``WIN_CH/8`` (8 / 2) with BF16 operands; with ``wt_int4`` the smaller of that
  and ``G/4 = 8 << gsel``. Both are powers of two (the check and the nest refuse to
  elaborate otherwise), so the smaller divides the larger and a K-slice never spans two
  weight groups. Vision-inference: W4A8 8 with ``G = 32`` and 16 otherwise, W4A16 always 8;
  Sensor-hub: W4A8 4, W4A16 2 (every ``G/4`` is at least 8). A pool command takes the value
  of its ``dtype`` (no K-slice is run).
* ``fp_acc = (dtype == BF16) || wt_int4 || fp8``: the drained values are binary32 (BF16
  or FP8 operands, INT4 weights). For a pool command it equals ``dtype``: BF16 pooled
  values are binary32 as well, so the post-processor takes one selection for both
  (post-processor chapter).
* ``fp8``, ``act_e5m2``, ``wt_e5m2``, ``out_fp8``, ``out_e5m2``, ``e5m2_inf``: the word 0
  fields of a compute command, each format bit ANDed with its enabling fields; all zero
  for a pool command. With ``fp8`` the layer keeps ``dtype = DT_INT8`` (0x78), so the
  window, the weight stream decoder (one byte per value, INT8 value-byte check) and the
  loop nest take their INT8 paths.

Band fields (``cp_cmd_t.stream``; zero unless the command is an accepted compute command
with ``ext_io``): ``ext_io = 1``; ``ext_in = {ext_in_hi, in_base_hi, in_base}``,
``ext_out = {ext_out_hi, out_base_hi, out_base}``; ``in_buf0 = 256*in_buf``,
``in_buf1 = in_buf0 + 256*in_buf_size``, ``out_buf0 = 256*out_buf``,
``out_buf1 = out_buf0 + 256*out_buf_size``; ``band_rows``; ``in_span``;
``in_row_bytes = in_w*in_pix_pitch`` and ``out_row_bytes = out_w*out_pix_pitch`` (at most
65535 by checks 0x52 and 0x53); ``band_pix = band_rows*out_w``;
``in_step = band_rows*stride*in_row_pitch``; ``out_step = band_rows*out_row_pitch``;
``in_pad_off = pad_top*in_row_pitch``. ``layer.in_base`` and ``layer.out_base`` keep the
descriptor's 20-bit fields.

A failing check produces a rejected command: its record has status ABORTED, class
``ERR_DESC`` and ``err_info = {16'b0, word[15:8], code[7:0]}``, where ``word`` is the
descriptor word holding the failing field. The checks are made in the order below; the
first one that fails is reported. An unreadable descriptor (fetch flags) is not checked:
its record has status ABORTED, class ``ERR_RD_BUS`` (any SLVERR/DECERR beat) or
``ERR_RPOISON`` (poisoned beats only), tag 0, ``err_addr`` the descriptor address, and it
raises no done interrupt.

====== =================== ==== ====================================================
code   name                word condition that fails
====== =================== ==== ====================================================
0x01   DCHK_OPCODE         0    opcode not 0x01, 0x02 or 0x03
0x02   DCHK_RSVD           n    reserved bits set; ``n`` is the lowest such word
0x03   DCHK_EXT_IO         1    ``ext_io`` set on a pool command (band streaming is
                                for compute commands)
0x78   DCHK_FP8_DTYPE      0    compute with ``fp8`` and ``dtype = 1``
0x79   DCHK_FP8_INT4       0    compute with ``fp8`` and ``wt_int4``
0x7A   DCHK_FP8_OUT_FMT    0    compute with ``out_fp8`` and ``out_fmt = 1``
0x10   DCHK_DMA_ROW_BYTES  5    ``row_bytes == 0``
0x11   DCHK_DMA_ROWS       5    ``rows == 0``
0x12   DCHK_DMA_PLANES     6    ``planes == 0``
0x13   DCHK_DMA_EXTENT     4    scratchpad extent above the scratchpad size
0x20   DCHK_MODE           1    compute mode 3
0x40   DCHK_POOL_MODE      1    pool mode 3
0x21   DCHK_KH             1    ``kh == 0`` (compute, pool)
0x22   DCHK_KW             1    ``kw == 0`` (compute, pool)
0x23   DCHK_STRIDE         1    stride not 1 or 2 (compute, pool)
0x24   DCHK_DIL            1    compute dil not 1..8
0x41   DCHK_POOL_DIL       1    pool dil not 1
0x25   DCHK_IN_H           3    ``in_h == 0`` (compute, pool)
0x26   DCHK_IN_W           3    ``in_w == 0`` (compute, pool)
0x27   DCHK_IN_C           4    ``in_c == 0`` (compute, pool)
0x28   DCHK_OUT_H          7    ``out_h == 0`` (compute, pool)
0x29   DCHK_OUT_W          7    ``out_w == 0`` (compute, pool)
0x2A   DCHK_OUT_C          8    ``out_c == 0`` (compute, pool)
0x2B   DCHK_MATMUL_SHAPE   1    matrix multiply with a kernel, stride, dilation or pad
0x2C   DCHK_DW_CHANNELS    8    depthwise with ``out_c != in_c``
0x42   DCHK_POOL_CHANNELS  8    pool with ``out_c != in_c``
0x43   DCHK_POOL_OUT_FMT   1    pool with ``out_fmt != dtype``
0x44   DCHK_POOL_RESIDUAL  1    pool with ``residual_en``
0x45   DCHK_POOL_GSHAPE    1    global average pool (mode 2) with ``kh``, ``kw`` or
                                ``stride`` not 1, or padding
0x46   DCHK_POOL_GOUT      7    global average pool with ``out_h`` or ``out_w`` not 1
0x2D   DCHK_OUT_H_SIZE     7    ``out_h`` does not satisfy the output size formula
                                (compute, pool modes 0 and 1)
0x2E   DCHK_OUT_W_SIZE     7    ``out_w`` does not satisfy the output size formula
                                (compute, pool modes 0 and 1)
0x2F   DCHK_IN_PIX_PITCH   4    compute ``in_pix_pitch`` below ``Cp`` elements
                                (``Cp`` bytes INT8 and FP8, ``2*Cp`` bytes BF16)
0x34   DCHK_K_RANGE        4    ``Cp`` above 65535 (compute, pool) or
                                ``kh*kw*Cp/4`` above 65535 (compute): layer fields are
                                16 bits; an addition to the formats chapter's list
0x60   DCHK_BF16_IN_BASE   2    BF16 operands, ``ext_io = 0``, ``in_base`` odd
0x61   DCHK_BF16_IN_PIX    4    BF16 operands, ``in_pix_pitch`` odd
0x62   DCHK_BF16_IN_ROW    5    BF16 operands, ``in_row_pitch`` odd
0x63   DCHK_BF16_WT_BASE   10   compute with BF16 operands, ``wt_base`` odd
0x64   DCHK_BF16_EXT_IN    2    BF16 operands, ``ext_io = 1``, ``ext_in`` odd
0x65   DCHK_BF16_OUT_BASE  6    BF16 output, ``ext_io = 0``, ``out_base`` odd
0x66   DCHK_BF16_OUT_PIX   8    BF16 output, ``out_pix_pitch`` odd
0x67   DCHK_BF16_OUT_ROW   9    BF16 output, ``out_row_pitch`` odd
0x68   DCHK_BF16_RES_BASE  14   BF16 output, ``residual_en``, ``res_base`` odd
0x69   DCHK_BF16_EXT_OUT   6    BF16 output, ``ext_io = 1``, ``ext_out`` odd
0x70   DCHK_INT4_GSEL      1    compute with ``wt_int4``, ``wt_gsel`` above 3
0x71   DCHK_SCALE_ALIGN    14   compute with ``wt_int4``, ``scale_pitch`` not a
                                multiple of 8 (a misaligned scale table)
0x72   DCHK_SCALE_PITCH    14   compute with ``wt_int4``, ``scale_pitch`` below
                                ``8*NG`` (``NG = ceil(K/G)``: the block rows'
                                records would overlap)
0x73   DCHK_SCALE_RANGE    13   compute with ``wt_int4``, scale table end
                                ``256*scale_base + (BR-1)*scale_pitch + 8*NG``
                                above the scratchpad size
0x50   DCHK_BAND_ROWS      12   ``band_rows == 0``
0x51   DCHK_EXT_OUT_PITCH  8    ``out_pix_pitch != out_c*e``, ``e`` the output
                                element size (2 with ``out_fmt = 1``, else 1)
0x52   DCHK_EXT_IN_ROW     4    ``in_w*in_pix_pitch`` above 65535
0x53   DCHK_EXT_OUT_ROW    8    ``out_w*out_pix_pitch`` above 65535
0x54   DCHK_IN_BUF_RANGE   5    ``in_buf_size == 0``, or
                                ``256*(in_buf + 2*in_buf_size)`` above the
                                scratchpad size
0x55   DCHK_OUT_BUF_RANGE  9    ``out_buf_size == 0``, or
                                ``256*(out_buf + 2*out_buf_size)`` above the
                                scratchpad size
0x56   DCHK_IN_BUF_SIZE    10   ``min(in_span, in_h)*in_row_pitch`` above
                                ``256*in_buf_size``
0x57   DCHK_OUT_BUF_SIZE   11   ``min(band_rows, out_h)*out_row_pitch`` above
                                ``256*out_buf_size``
0x58   DCHK_BUF_OVERLAP    9    input and output buffer regions overlap
0x59   DCHK_BUF_WEIGHTS    10   a buffer region overlaps the weight image
                                ``[wt_base, V + wt_val_bytes)``
0x5A   DCHK_BUF_PARAMS     13   a buffer region overlaps the parameter records
                                (and the table with ``act = 3``)
0x5B   DCHK_BUF_RESIDUAL   14   ``residual_en`` and a buffer region overlaps the
                                residual tensor
0x5C   DCHK_BUF_SCALES     13   ``wt_int4`` and a buffer region overlaps the scale
                                table ``[S, S + (BR-1)*scale_pitch + 8*NG)``
====== =================== ==== ====================================================

Codes 0x78..0x7A (FP8 combinations) are made only for a compute command, after 0x02 and
0x03 and before every code below them in the table. Codes 0x60..0x69 (BF16 element
alignment, data formats chapter) apply to compute and pool commands, after the codes
above them in the table. Codes 0x70..0x73 are made only for
a compute command with ``wt_int4``, after the alignment codes. Codes 0x50..0x5C are made
only for a compute command with ``ext_io`` (0x5C only with ``wt_int4`` as well), after
every other check. The table is in check order. Every combination of ``dtype``, ``out_fmt``, ``act`` and
``residual_en`` is a valid compute command, and a pool command may take any ``act``.
Codes 0x04 and 0x30..0x33 are not produced (they named the pool opcode, BF16 operands,
BF16 output, the PWL table and residual add, which are accepted now). A pool command is
dispatched as a compute command with ``layer.is_pool`` set.

Execution sequencer (ri_cp_exec)
--------------------------------

Structure. ``ri_cp_exec`` (the ports ``ri_cp_top`` connects) holds the state machine,
dispatch and overlap decisions, the back-command control (``bk_v``, ``bk_fin``,
``bk_quiet``, replay), the fatal detection, the abort drain counter, the stop and ring
index registers and the task and layer registers. ``ri_cp_rec`` holds everything of a
command's record: the event input registers (unit reports, both DMA ports' done pulses and
results, software abort, job FIFO parity, the statistics inputs), the sorting of the unit
reports (no command, front, back), the front and back record state (``cp_cst_t`` of
``ri_cp_pkg``), the ``ABORTED`` flag of the front record, the own reports and the record
presented to the writer. The sequencer gives it its phase (active, dispatch, overlap,
record state, back command in flight) combinationally and takes back the event and abort
flags, all from ``ri_cp_rec``'s registers. ``ri_cp_ev`` is the event capture of one
command: the precedence chain and classification of one cycle's events and the capture
of the first error into the record state; the front instance has both DMA ports, the back
instance none (the back command is a resident compute command). The split changed no
cycle at any port of ``ri_cp_top`` (Verification status: equivalence check).

FSM states:

============== ===================================================================
state          action
============== ===================================================================
EX_IDLE        dispatch the checked command when ``CTRL.ENABLE``, not stopped, not
               fatal (or run the front command again after a back command's abort);
               a rejected command goes straight to EX_REC
EX_DMA_REQ     offer ``dma_task_t`` on the port of its direction until accepted
EX_DMA_WAIT    wait for that port's done (a store reports done after its B responses)
EX_CMP_START   layer and stream registered: start the band sequencer and the nest;
               ``o_layer_valid`` rises
EX_CMP_RUN     bands running; leaves at the band sequencer's done (the last band's
               store done, or the resident band's post-processor jobs done); an
               overlapped dispatch returns to EX_CMP_START (Command overlap)
EX_SETTLE      two cycles for error reports still in the input registers
EX_ABORT       ``o_flush`` pulsed, ``o_dma_abort`` held, two cycles
EX_DRAIN       wait for ``i_dma_idle`` and every compute idle (and the nest idle)
EX_REC         hand the record(s) to the writer when it is free (a back command's
               first), then EX_IDLE
EX_FATAL       fatal error: nothing is issued until reset
============== ===================================================================

Error capture. Unit reports (``i_err``, every index except the command processor's own,
whose events enter directly) are registered once. Two kinds of report belong to no
command and are not classified for the executing one (they reach the error log, which
takes ``i_err`` directly, and nothing else): a report with source ``SRC_SCRUB`` (the
scrubber reads on its own schedule, so its uncorrectable word is no data of the command,
whatever ``ERR_POLICY`` bit 2 says), and a TIMEOUT with source ``SRC_AXI`` whose
``info[7:4]`` is the descriptor-fetch or completion-record ID (it concerns a descriptor
or a record, not the command; see Client response waits). From dispatch until the record
is handed over, the first remaining event (lowest index first within a cycle) is captured
for the record (class, ``info``, address), together with the DMA results of both task
ports and the processor's own events (descriptor rejection, software abort, job FIFO
parity). Both ports' done pulses and results are registered once; when both report an
error in one cycle (a band load and a band store), the load's result is taken before the
store's, and both are classified. Precedence within a cycle: unit report (lowest index),
load result, store result, job FIFO parity, software abort.
Classification of every remaining event, not only the first:

* command class (DESC, FORMAT, WR_BUS, TIMEOUT, FIFO_CTRL, SW_ABORT): abort;
* data class (RD_BUS, RPOISON, SPM_UE, ACC_UE, FIFO_DATA): abort when its
  ``ERR_POLICY`` bit is set, otherwise the command completes POISONED;
* fatal class (DQ_PARITY, CTRL_PAR, HUNG) from any unit and any source at any time,
  ``i_hung``, a queue parity error, an abort drain longer than ``DRAIN_LIMIT``
  (non-zero), or a fetch or record response wait longer than ``DRAIN_LIMIT``: fatal.

``i_csr_pulse.sw_abort`` during a command aborts it with ``ERR_SW_ABORT``; outside a
command it is ignored.

Abort sequence and timing. Cycle ``t``: an abortable event is on a unit's ``o_err``.
``t+1``: it is in the input register. ``t+2``: the abort request is set and the nest
stops generating jobs. ``t+3``: state EX_ABORT, ``o_dma_abort`` high and ``o_flush`` high
for this one cycle (the nest's job FIFOs and every compute unit drop their work).
From ``t+5`` state EX_DRAIN waits until ``i_dma_idle`` and all five compute idles
are high; the cycle after, the record (status ABORTED) is handed to the writer's queue
and ``o_dma_abort`` drops; the cycle after that the next queued, already checked command
is dispatched. With ``CTRL.STOP_ON_ERR`` the queue stops instead (``o_sts.stopped``)
after handing over any ABORTED record (including a rejected descriptor) until
``i_csr_pulse.resume``.

Latency after a failed command (requirements, section 8: the next command issues its
first read within 64 cycles of the last outstanding response). Cycle ``r`` is the
handshake of the failed command's last outstanding response (its last R beat or B on
AXI, or the response that lets the last compute unit go idle):

===== ==================================================================================
cycle event
===== ==================================================================================
r+1   DMA outstanding counter at zero; the beat is in the R capture register and pops
      its read tracker
r+2   trackers empty: the DMA task ends (``finish``)
r+3   DMA ``o_idle`` high (no task, nothing outstanding); EX_DRAIN sees it
r+4   EX_REC: the record enters the writer's queue; ``o_dma_abort`` low
r+5   EX_IDLE: the next checked command is dispatched
r+6   DMA command: task offered and accepted (the DMA engine's ready is registered from
      its task state and the previous cycle's abort, low since ``r+5``). Compute or pool
      command: the band sequencer and the nest start
r+7   DMA: the row walk starts (``start_r``); compute: ``o_layer_valid`` high, the
      resident band offered and taken (NS_BAND); ``ext_io``: LD_PREP
r+8   compute: NS_PASS; ``ext_io``: LD_CALC
r+9   compute: NS_GROUP; ``ext_io``: LD_WAIT (both input buffers are empty)
r+10  compute: NS_PREP (pool: the first post-processor job is pushed); ``ext_io``: the
      first band's load task offered on the load port
r+11  compute: NS_EMIT pushes the first window fill and weight job
r+12  DMA: ARVALID of the first burst (row, burst splitter, load channel request and AR
      output registers; issued when ARREADY is high); compute: the first fill and
      weight job offered to the activation window and the weight stream decoder, which
      issue their first scratchpad reads after their own request latency (their
      chapters)
r+16  ``ext_io``: ARVALID of the first band load's first burst (the DMA engine's six
      cycles from task offer to ARVALID, as for a DMA command)
===== ==================================================================================

So a DMA load's first read is offered 12 cycles after the last response, 52 cycles
inside the requirement; a resident compute command's first job is offered at ``r+12``
and the remaining budget (52 cycles) covers the consumer's request stage and the
scratchpad arbitration; a band-streaming command's first read is its first band load
at ``r+16``. The budget holds when: the next descriptor is in the queue and checked
(the check takes 22 cycles, 40 for a compute command with ``ext_io``, and overlaps the
failed command, which lasted at least its responses' latency; a rejected descriptor has no outstanding response and the next
check starts the cycle after its dispatch), ``CTRL.STOP_ON_ERR`` is clear, and the
completion writer's queue has room (fewer than three earlier records still waiting for
their B response). The record write does not delay the next command: the writer's
2-entry queue takes the record while an earlier one waits for its B. The command
processor's cycles above come from reading the RTL; the band sequencer's (start to the
resident band offer 1 cycle, start to the first load offer 4 cycles) were also seen in
its throw-away harness (Verification status). The DMA engine's part was measured in a
throw-away harness of ``ri_dma_top`` (not kept): ``o_idle`` 3 cycles after the last R
beat of an aborted load, ARVALID of the next load 6 cycles after its task offer.
``err_latency_v`` and ``err_latency_s`` measure the 64-cycle latency at the top level
(errors chapter).

An offered DMA task is withdrawn when an abort or a fatal error occurs before it is
accepted; otherwise handshake outputs are stable until accepted.

Statistics. ``cycles`` counts from the dispatch cycle (value 1) to the cycle the record
is handed over (the write's address is offered in the next cycle); ``nz_macs`` adds
``i_nz_slots * NUM_LANES`` (a shift) every cycle of the command (input registered);
``poison_count`` adds ``i_vpp_poison`` every cycle and, for a DMA command, its task's
count; the band tasks' counts of a compute command are not added (dataflow chapter, Band
streaming: the record counts the poisoned lanes the post-processor wrote).

With a back command in flight its record keeps counting ``cycles`` and takes every
``i_vpp_poison``; the front command's ``poison_count`` starts with its own post-processor
jobs, its ``nz_macs`` with its dispatch.

Record status: ABORTED when aborted or rejected, else POISONED when a data error was seen
or ``poison_count`` is non-zero, else OK. ``err_class``, ``err_info`` and ``err_addr``
are the first captured error (zero when none). ``desc_index`` is the ring index of the
command.

Command overlap (ri_cp_exec)
----------------------------

The execution sequencer keeps two sets of record state: the front command's (the one
the front units work for) and the back command's (whose post-processor jobs finish).
Overlapped dispatch, in EX_CMP_RUN: the front command is a resident compute command
(``cur_res``), no back command is in flight, the front command has no abort request and
no event in this cycle, its band sequencer's done has not come, ``i_front_free`` has been
high for this and the two previous cycles (``ff_cnt``), and the checked command is a
resident compute command (not pool, ``ext_io = 0``) with ``wait_prev = 0``; ``CTRL.ENABLE``
set, not stopped, not fatal. ``i_front_free`` (``ri_cp_top``) is the nest's
``o_front_done`` (NS_DRAIN, fill and weight queues empty, the last band's mark still
waiting) with the decoder, window and scheduler idle and the accumulator's update path
idle (``o_upd_idle``: reduction, read-modify-write pipeline and report queue empty). In
that cycle the front state is copied to the back state (``cycles + 1``, the counts of
the cycle added), the checked command is taken into the front registers (``o_layer``,
``o_stream``, tag, counts restarted), ``cont`` is set, and EX_CMP_START starts the band
sequencer and the nest with ``o_nest_cont``. ``o_vpp_layer`` is not changed: it follows
``o_layer`` at a dispatch from EX_IDLE and takes ``o_layer`` when the back record is
handed over.

Next-command announcement (``o_pre_valid``, ``o_pre_layer`` to the top's
``o_wsd_pre_valid`` and ``o_wsd_pre_layer``, combinational from registers): high in
EX_CMP_RUN while the front command is a resident compute command in its last pass
(the nest's ``o_last_pass``) without an abort request, the checked command may overlap
it (the condition of the overlapped dispatch on the checked command) and the queue is
enabled, not stopped, not fatal; ``o_pre_layer`` is the checked command's layer. The
weight stream decoder loads that command's first base table meanwhile (decoder chapter,
Cursor scheme), so its first weight job finds the table. The announced command runs next
whether it overlaps or starts after the front record; a DMA command between the two
(which could rewrite the weights) would itself be the checked command, so the later one
is not announced while an earlier command runs.

Back command: ``o_back_wait`` (back in flight, its band done not seen) routes the nest's
band-done pulse to the sequencer instead of the band sequencer; the pulse sets
``bk_fin``. ``bk_quiet`` counts cycles with ``bk_fin``, ``i_post_idle`` and no back event;
at ``SETTLE_CYC`` (2), with the writer's queue ready, the back record is handed over
while the front command is in EX_CMP_START or EX_CMP_RUN. ``o_vjob_hold`` (back in
flight) keeps the nest from handing out a front command's post-processor job. Unit
reports of the post-processor, of the accumulator drain path
(``i_acc_err_drain``) and of the scratchpad with a post-processor port in
``info[19:16]`` go to the back command while it is in flight, as does a parity error of
a back job's head (``i_fifo_par_back``); software abort goes to both. Fatal classes stop
everything as before.

Aborts with two commands in flight. A back command's abort request leads EX_CMP_RUN to
EX_ABORT (flush, DMA abort, drain of both), with ``rp_cand`` set; in EX_REC the back
record (ABORTED) is handed over first; then, if the front command has no abort request,
``rp`` is set and EX_IDLE dispatches it again from its registers (no queue pop; counts
restarted, captured error and data flag kept; after ``resume`` when the back record
stopped the queue), else its own ABORTED record is handed over. A front abort request
with a back command in flight keeps EX_CMP_RUN (``o_nest_halt`` high, front
post-processor jobs held) until the back record is handed over, then goes to EX_ABORT
as usual (a front job handed out in the cycles before the flush is dropped by it). Two records leave
one per cycle at most, back first; ``desc_index`` is the ring index of the oldest command
in flight.

Timing, measured in ``perf_overlap_v`` (Vision-inference: two independent resident 1 x 1
convolutions of 8 x 8 pixels, 64 input and 64 output channels, random 50 % sparse
weights, four pixel groups each), with the handshake cycles of the fill, weight-job and
post-processor-job ports, the post-processor's done pulses and the scheduler's tile and
MAC issue cycles printed by a trace build (not in the suite): the MAC array idles 128
cycles between the INT8 pair and 125 between the INT8 and the BF16 command. Of the 128:

* A's last slot group to the done pulse of A's third post-processor job (of four): 20
  cycles. That pulse is the bank barrier of B's first pixel group (it uses the bank of
  A's last group but one); B's first weight job leaves in the cycle after it.
* B's first weight job to B's first tile at the scheduler: 102 cycles, then 6 more to its
  first slot group. About 80 of them are the decoder's base-table load of a new command
  (``cmd_first``: every pointer of the pass read as two 4-byte halves, then the first
  column index of every block row); a weight job without a load takes 22 cycles to its
  first tile and 29 to its first slot group. A's own first job takes the same 102.

INT8 to BF16: barrier 18 cycles after A's last group, B's first weight job to its first
slot group 107. The front units' single layer register is not on this path: they are free
of A (``i_front_free``) 10 to 11 cycles before the done pulse that releases B's first
weight job. The pair is post-processor bound: the post-processor takes about 123 cycles per pixel group
of 64 channels, so the MAC array idles 49 to 70 cycles between the pixel groups of one
command as well (the bank barrier holds group n + 2 until group n is drained).

Those figures are of the previous version, in which the decoder loaded B's base table
after the barrier, with B's first weight job. A switch of the front units' layer per unit
was built and measured then (the window and the decoder with the scheduler's packing
stages each keeping A's layer until idle, B's fills and weight jobs held until then, B
dispatched once the nest had handed out A's jobs): the MAC array idled 142 and 126
cycles, as B's first weight job still waited for the barrier and then for the load, and
that build miscounted A's slot groups in B's ``nz_macs``; it was not kept.

This version takes the load off that path: the sequencer announces the checked command
to the decoder while the front command runs its last pass (``o_pre_valid``, above), the
decoder loads the announced command's first base table into the spare half of its tables
beside the walk, and B's first weight job swaps it in (one cycle, then three before the
walk) instead of loading it. B's first slot group then follows the barrier by the latency
of a job without a load (29 cycles to the first slot group in the previous version, plus
the swap's four), about 54 cycles after A's last group by the parts above; that sum is
an estimate, not a measurement. The barrier itself is unchanged: it still holds B's
first weight job in the nest's queue until A's last group but one is drained (the
weight jobs are not decoded ahead of it).

Band sequencer (ri_cp_band)
---------------------------

The band sequencer runs the three stages of the dataflow chapter (Band streaming) for a
compute command: it is started with the nest (``EX_CMP_START``) and takes the layer,
the decoded stream fields (``cp_stream_t`` of the checked command) and the pixel count
from the execution sequencer's command registers, which stay unchanged until the next
compute command. ``R = band_rows``, ``S = stride``.

Resident command (``stream.ext_io = 0``): one band ``{oy0 = 0, npix = out_h*out_w,
in_base = layer.in_base, out_base = layer.out_base, last = 1}``, offered in the cycle
after the start; no load, no store, no buffer state; the command is done at the nest's
band-done pulse. So a resident command runs the loop nest exactly as one band. A start
may come while a resident command's band is handed out and its done not yet seen (an
overlapped dispatch): the sequencer then runs the new command, and the earlier band's
done pulse goes to the execution sequencer (``ri_cp_top`` gates ``i_band_done`` with
``o_back_wait``).

Band streaming (``ext_io = 1``). Buffer states, one 2-bit state per buffer
(``IB[0]``, ``IB[1]``, ``OB[0]``, ``OB[1]``), all EMPTY at the start:

========= ===================================================================
state     meaning
========= ===================================================================
BUF_EMPTY free for its producer
BUF_FILL  the producer writes it: the band's load task (input), the band's
          post-processor jobs (output)
BUF_FULL  complete, waiting for its consumer
BUF_DRAIN the consumer reads it: the band's window fills (input), the band's
          store task (output)
========= ===================================================================

Transitions: load task accepted ``IB[b]`` EMPTY -> FILL, load done FILL -> FULL (a band
that loads nothing EMPTY -> FULL at once); band taken by the nest ``IB[b]`` FULL -> DRAIN
and ``OB[b]`` EMPTY -> FILL; the nest's band-done pulse ``IB[b]`` DRAIN -> EMPTY and
``OB[b]`` FILL -> FULL; store task accepted ``OB[b]`` FULL -> DRAIN, store done DRAIN ->
EMPTY. Every event acts on a buffer in one state only, so two events never meet on one
buffer. The flush of an abort and the next start return every buffer to EMPTY.

Stages, each with its own band counter and buffer index ``b`` (toggled per band):

============ ====================================================================
state        action
============ ====================================================================
LD_PREP      ``r0 = max(0, r0raw)``, ``r1 = min(in_h, r1raw)``, external address
             ``ext_in + (r0raw < 0 ? 0 : off)``, last-band flag
LD_CALC      ``rows = r1 - r0``, nothing to load when ``r1 <= r0``
LD_WAIT      wait until ``IB[b]`` is EMPTY; then the task register is loaded (or, with
             nothing to load, ``IB[b]`` becomes FULL and the next band is prepared)
LD_REQ       offer the load task on the load port
LD_BUSY      wait for the load port's done
C_PREP       band fields: ``oy0``, ``npix = min(band_pix, pixels left)``, ``in_base =
             IB[b] - (r0raw < 0 ? 0 : in_off)``, ``out_base = OB[b] - out_off``
             (20-bit wrap), last flag
C_WAIT       wait until ``IB[b]`` is FULL and ``OB[b]`` is EMPTY
C_OFFER      offer the band to the nest until taken
S_PREP       ``rows = min(R, out_h - y0)``, last flag
S_WAIT       wait until ``OB[b]`` is FULL; then the task register is loaded
S_REQ        offer the store task on the store port
S_BUSY       wait for the store port's done; after the last band's, ``o_done``
============ ====================================================================

The load task is ``{dir 0, ext_addr, spm_addr IB[b], row_bytes = in_row_bytes, rows,
planes 1, ext_row_stride = spm_row_stride = in_row_pitch, plane strides 0}``, the store
task ``{dir 1, ext_addr = ext_out + y0*out_row_pitch, spm_addr OB[b], row_bytes =
out_row_bytes, rows, planes 1, row strides out_row_pitch, plane strides 0}``.

Counters, all incremental (one add per field and band; no multiply or divide): the
output rows left ``out_h - y0`` (17 bits, minus ``R`` per band; the last band is the one
with at most ``R`` left); ``r0raw = y0*S - pad_top`` and ``r1raw = r0raw + in_span``
(21-bit signed, plus ``R*S`` per band, a shift of ``R``); the input row offset
``r0raw*in_row_pitch`` (40 bits for the external address, 20 for the buffer base, plus
``in_step`` per band, starting at ``-in_pad_off``); the output offset ``y0*out_row_pitch``
(20 bits, plus ``out_step``); the external output address (40 bits, plus ``out_step``);
the pixels left (32 bits, minus ``band_pix``). Products that do not change per band
(``in_span``, ``band_pix``, ``in_step``, ``out_step``, ``in_pad_off``, the row bytes and
the buffer bases) are the descriptor check's. Each stage keeps its own copy of the
counters it needs, so no stage waits for another's arithmetic. The widest logic of a
stage is one 40-bit add or a compare and a select.

Barrier waits (registered levels to ``o_sts.bar_*``, one cycle behind the state they
describe, zero for a resident command and while an abort or fatal error holds the
sequencer): ``bar_load`` while the load stage has a band and is in LD_PREP, LD_CALC or
LD_WAIT with ``IB[b]`` not EMPTY; ``bar_in`` while the compute stage is in C_PREP or
C_WAIT, the nest is ready for a band and ``IB[b]`` is not FULL; ``bar_out`` in the same
states with ``IB[b]`` FULL and ``OB[b]`` not EMPTY; ``bar_store`` while the store stage
is in S_PREP or S_WAIT with ``OB[b]`` not FULL. The preparation cycles count as waiting
only while the buffer condition is false, so a stage that finds its buffer ready is
never counted.

Timing: start to the resident band offer 1 cycle; ``ext_io``: start to the first load
offer 4 cycles; a load's done pulse to the band offer 2 cycles (the band's fields are
prepared while its load runs); the nest's band-done pulse (one cycle after the done of
the band's last post-processor job) to the store offer and to the load offer of band
``n+2`` 2 cycles; a store's done to the offer of band ``n+2`` to the nest 2 cycles. A
band loads while the previous band computes and the one before it stores: with the DMA
engine running a load and a store task at the same time the three stages overlap; with
one task at a time inside the engine, the load and the store of a band pair wait for
each other at the ports and nothing else changes.

Abort and fatal error: ``i_halt`` (the abort request or the fatal state) withdraws the
load, store and band offers in the next cycle (the cycle ``o_dma_abort`` rises, so no
task is offered while the abort is held) and stops every stage; a task accepted before
is drained by the DMA engine, and its done pulse, which may come after the flush, finds
the sequencer idle and is ignored. The flush returns every stage and buffer to idle and
EMPTY. ``o_busy`` (start to done or flush) is part of the compute idle of the drain.

Loop nest (ri_cp_nest)
----------------------

The nest follows the dataflow chapter with ``E`` = accumulator entries per bank (128 /
32), ``KS`` = tile columns per K-slice, ``L`` = lanes (16 / 4). ``KS`` is the layer's
``ks_cols`` (descriptor check, derived layer fields) and a slice covers ``CH = 4*KS`` K
elements: a window buffer holds ``WIN_CH`` bytes per pixel, so ``KS = WIN_CH/4`` (16 / 4,
``CH = WIN_CH``) for INT8 operands and ``KS = WIN_CH/8`` (8 / 2, ``CH = WIN_CH/2``) for
BF16 operands, and with INT4 weights ``KS`` is at most ``G/4``. ``PE`` = block rows per
pass is ``E``, or ``E/2`` (64 / 16) with INT4 weights (``layer.wt_int4``: an entry holds
the group partial and the running sum). The nest runs the passes, pixel groups and
K-slices over the pixels of one band at a time. FSM states:
``NS_IDLE``, ``NS_BAND`` (take the next band, ``o_band_ready``; block row 0),
``NS_PASS`` (entries of the pass ``min(PE, br_left)``, the band's first pixel),
``NS_GROUP`` (pixel count ``min(L, pix_left)``, slice position 0), ``NS_PREP`` (last-slice
flag, depthwise block-row range, INT4 group end: ri_cp_nest_slice), ``NS_EMIT`` (push fill and weight job), ``NS_NORM``,
``NS_VJOB`` (push post-processor job; after the band's last job NS_BAND, or NS_DRAIN
after the last band's), ``NS_GADV``, ``NS_DRAIN`` (wait until every post-processor job is
done and the job queues are empty, then NS_IDLE).

Bands. The band's ``oy0``, ``npix``, ``in_base``, ``out_base`` and ``last`` are
registered when it is taken; every window fill carries the band's ``in_base``
(``win_fill_t.in_base``) and every post-processor job its ``out_base``
(``vpp_job_t.out_base``). Pixel groups start at ``(band.oy0, 0)`` and count down the
band's ``npix``, so a group never spans two bands. The next band is taken in the cycle
after the band's last post-processor job is pushed, so there is no drain bubble between
bands; the bank barrier, the window-buffer alternation, the FIFO parity and the
injection are unchanged and run across bands as across groups.

Band completion. When a band's last post-processor job is pushed, the running count of
pushed jobs is queued as the band's mark (2 entries; ``o_band_ready`` stays low while
two marks wait). The done pulses ``i_vpp_done`` come in job order, and a job is done only
after it was pushed, so the band is complete when the done count reaches its mark:
``o_band_done`` pulses in the next cycle, once per band, in band order. The 16-bit counts
compare correctly while fewer than 32768 jobs are pushed and not done, far above what the
job queues and the bank barrier allow (asserted).

Position arithmetic is incremental, without divide or modulo:

* Pixel groups: ``(oy0, ox0)`` starts at (0, 0); after each group ``ox0 += L``, then in
  NS_GADV ``while ox0 >= out_w: ox0 -= out_w, oy0 += 1``, one subtraction per cycle;
  ``pix_left`` counts down by ``L``.
* K-slices: slice ``s`` starts at K element ``s*CH``; the nest keeps
  ``(ky0, kx0, ci0)`` with ``ci0`` in channels (elements, not bytes), which the window
  fill carries. After each slice ``kc0 += KS`` and ``ci0 += CH``, then in
  NS_NORM ``while ci0 >= Cp: ci0 -= Cp`` and the tap advances (``kx0`` wraps at ``kw``
  into ``ky0``). The last slice is ``kc0 + KS >= kc_total``.
* Passes: ``br_base += PE``, ``br_left -= PE`` after the last group of a pass, so the
  post-processor jobs of an INT4 layer have ``nent <= E/2`` and their ``ch0 = 4*br_base``
  steps by ``4*E/2`` channels (256 / 64).

Depthwise restriction: a slice that lies inside one tap (``ci0 + CH <= Cp``, or the
slice starts in the last tap) covers block rows ``ci0/4 .. ci0/4 + KS - 1``; its weight
job streams their intersection with the pass (``br_lo``, ``br_hi`` relative to
``br_base``). An empty intersection is clamped to one entry, which has no tile in the
slice and costs no value read. Other slices stream every entry of the pass.

INT4 weight groups (``layer.wt_int4``; dataflow chapter, Loop nest and Weight groups). The
nest is the one above with ``KS = ks_cols`` and ``PE = E/2``; the window fills are
unchanged apart from the slice width (a fill still fills the whole buffer from the
slice's first K element; the decoder delivers only the slice's tiles). Each weight job
also carries:

* ``gend``: the slice is the last of its weight group, ``(s+1)*KS*4`` a multiple of ``G``,
  or the pixel group's last slice. Since ``kc0 = s*KS`` and ``KS`` divides ``G/4``, this is
  ``(kc0 + KS) mod (G/4) == 0``: the low ``3 + gsel`` bits of ``kc0 + KS`` (a 6-bit add
  and a mask), or the last-slice flag. Registered in NS_PREP with the other slice fields.
* ``grp``: the slice's group index ``kc0*4/G``, kept as a counter: zero at the pixel
  group's first slice (NS_GROUP), plus one after each ``gend`` job is pushed (asserted
  equal to ``kc0 >> (3 + gsel)``). No divide.
* Depthwise union: a ``gend`` job streams the union of the block-row ranges of its
  group's slices, ``br_lo = min`` and ``br_hi = max`` over the group's jobs (each range the
  depthwise restriction above, clamped to the pass), so every block row that updated a
  partial in the group receives the group end (the decoder gives a block row of the range
  without a tile in the slice a null tile). The running minimum and maximum of the
  group's earlier jobs are registered when each job is pushed and cleared after a
  ``gend`` job and at NS_GROUP; the job's fields are one 8-bit compare and select of
  registers. The union of a non-depthwise job is the whole pass, as its own range is.
  Since a group's slices may cross a tap boundary (``Cp`` not a multiple of ``G``), the
  union is the smallest interval holding every range, not their exact set union; the
  extra block rows cost one null tile each.

Limits (all from the descriptor check): ``NG <= 511`` (code 0x72 with a 12-bit
``scale_pitch``), so ``grp`` fits 9 bits of its 16-bit field; ``G/4`` is 8 to 64 tile
columns and ``KS`` 2 to 16, so one group is 1 to 32 slices. Non-INT4 layers have
``gend = 0`` and ``grp = 0`` in every job and run as before. The rate is unchanged: one
slice per three cycles plus the normalization steps; an INT4 layer with a narrower slice
(Vision-inference W4A8 with ``G = 32``: 8 tile columns) has twice the slices of the INT8
layer, each half the array work.

Band streaming and command overlap of INT4 layers are those of every compute command:
bands are cut by pixels, so each band runs the passes of ``PE`` block rows; an
overlapped dispatch still needs ``i_front_free``, which includes the accumulator's idle
update path, so an INT4 command after or before an INT8 or BF16 command (or another INT4
command) starts only when the update path holds no group of the earlier one.

Pool commands (``layer.is_pool``, never ``wt_int4``): the nest runs the same passes (``E`` block rows of
four channels, i.e. ``pass_channels = 4*E`` channels, 512 / 128) and pixel groups, but
pushes no window fill and no weight job: after NS_GROUP it goes straight to NS_VJOB and
pushes one post-processor job per (pass, pixel group) with ``pool = 1``, ``ch0 = 4 *
br_base``, ``nent`` the entries of the pass and the group's first pixel and pixel count.
Its ``bank`` field is the current bank and is unused; the bank does not toggle and the
bank barrier does not apply (no weight job carries ``pg_first``). A pool command is
always resident, so it is one band; it completes when every job has pulsed
``i_vpp_done``.

Window buffer and bank alternate globally: ``buf_id`` toggles with every slice pushed and
``bank`` with every compute group, across commands (not reset by an abort).

Rate: one slice per three cycles (NS_PREP, NS_EMIT, NS_NORM) plus one cycle per extra
subtraction and one cycle per band (NS_BAND), against a window fill of at least 32 cycles
(Vision-inference) or 8 (Sensor-hub); fills, weight jobs and post-processor jobs leave
through 2-entry ``ri_fifo`` queues (``ri_cp_nest_jobq``) with one even-parity bit per
entry (internal FIFO IDs 0 fill, 1 weight job, 2 post-processor job; ID 3 is reserved). The entries are control
fields only: a head that fails its check is never handed out, is reported once
(``ERR_FIFO_CTRL``, the command aborts) and is removed by the abort's flush. The common
cell ``ri_fifo_inj`` applies INJ_FIFO to the next write of the selected queue (either
value of ``inj_mask[4]`` flips the entry's parity bit) and pulses ``o_evt.inj_done`` for
a single shot. So the nest runs ahead of the array by up to two slices plus the job in
preparation. In the cycle of ``o_flush`` no fill or job is offered, so no handshake
completes while the consumers drop their work.

Bank barrier: a weight job marked ``pg_first`` (the first of group ``n``) leaves the queue
only when at most one group is outstanding at the post-processor, i.e. the
post-processor job of group ``n-2`` (same bank) has pulsed ``i_vpp_done``. The counters
of started groups, handed-out post-processor jobs and done pulses, the job counts and the
band marks are reset by a flush and at a start without ``i_cont``; an overlapped start
(``i_cont``, from NS_DRAIN) keeps them, so the barrier and the band-done pulses run on
across the two commands.

Last pass (``o_last_pass``, a register): set in NS_PASS when the pass is the last of the
last band (the block rows left fit one pass), cleared in NS_BAND, NS_IDLE and by a
flush; no weight job of the command after it needs another base table of the decoder.

Overlap (``i_cont``): ``o_front_done`` is high in NS_DRAIN with the fill and weight-job
queues empty and the last band's mark waiting (not popped in this cycle), so its done
pulse comes after any start in this cycle. At an overlapped start every queued
post-processor job is the earlier command's; ``back_left`` counts those not yet handed
out. While ``i_vjob_hold`` is high only those are handed out (the head is the earlier
command's while ``back_left`` is non-zero, or in the start cycle while the queue holds a
job); a bad head of the earlier command is reported on ``o_par_err_back``. The
window-buffer barrier is kept by the window and the
scheduler (``o_win_full``) and needs nothing here. The command finishes when every
post-processor job it handed out is done and the job queues are empty.

Completion writer (ri_cp_cpl)
-----------------------------

Records handed over by the execution sequencer enter a 2-entry queue (``o_rec_ready`` is
its room), so a record is handed over even while the previous one waits for its B
response. The writer takes the queue head in ``CW_IDLE``; states ``CW_SEND`` (address and
data offered together; the record register shifts down one beat per accepted W beat: 1
beat Vision-inference, 4 Sensor-hub, all strobes set), ``CW_RESP`` (wait for B). The
address is ``CPL_BASE + 32*slot`` with ``CPL_BASE`` bits [4:0] taken as zero. On B:
``o_sts.cons_index`` increments, ``o_evt.done`` pulses when the descriptor had
``irq_en``, ``o_evt.cmd_err`` when the status is ABORTED. A B response with
SLVERR/DECERR is reported as ``ERR_WR_BUS`` (source CP, address of the record) on
``o_err`` and the index still advances. The next record is taken only after the B
response, so one record write is in flight and records are written and counted in ring
order. After a fatal error no record is accepted, but queued records are still written.

Own error reports (ri_cp_err, o_err)
------------------------------------


Source ``SRC_CP``, registered, one per cycle. The execution sequencer raises four kinds,
each a one-cycle pulse: a rejected descriptor (class DESC, RD_BUS or RPOISON, descriptor
address, ``err_info``; at dispatch), a completion write error (WR_BUS, record address),
a software abort (SW_ABORT) and a job FIFO parity error (FIFO_CTRL), and, once, the fatal
``ERR_DQ_PARITY`` / ``ERR_HUNG`` of its own detections (a fatal unit report is already in
the log). Several kinds may pulse in one cycle, so each kind has one pending register:

* the fatal report is sent first, in the cycle after its pulse;
* otherwise the lowest pending kind is sent (order: rejected descriptor, record write
  error, software abort, FIFO parity);
* otherwise the lowest new kind is sent in the cycle after its pulse, and the other new
  kinds of that cycle enter their pending registers.

A report that is not delayed therefore leaves one cycle after its event, as before. A
rejected descriptor comes at most every second cycle (dispatch, hand-over, dispatch) and
a record write error at most every third (one record write in flight, AW to B), so a
pending rejection waits at most one cycle (for the fatal report) and a pending write
error at most two; both are asserted never to merge. A new report of a kind whose
pending register still waits is merged into it; only the software abort and the FIFO
parity kinds can merge. Their reports carry no address or detail, so the merged reports
are identical, and another report is sent in the cycle of the merge: the error log's
capture and MULTI are unchanged. Those two kinds are asserted to wait at most 24 cycles
(the two address-carrying kinds leave at least one cycle in six free; a software abort
is a register write, at least eight cycles apart; FIFO parity errors stop with the
abort's flush).

Each pending register keeps only what varies in its kind: the whole report of a rejected
descriptor, the address of a record write error, and only the valid bit of the software
abort and FIFO parity kinds; the fixed fields (source, class, zero detail and address)
are restored at the register output, and assertions check that the sequencer's reports of
those kinds carry exactly those fields.

Client response waits (ri_cp_err)
---------------------------------

The DMA engine's watchdog also watches the descriptor-fetch and completion-record IDs
and reports their TIMEOUT (source ``SRC_AXI``, ``info[7:4]`` the ID) like any other. Such
a TIMEOUT aborts no command: the descriptor or record it concerns is still awaited, and
no abort drain covers it. Instead, a TIMEOUT of the fetch ID that finds a fetch
outstanding (issued, entry not yet pushed), or of the record ID that finds a record write
with its AW accepted and no B yet, starts a wait. The next response of that ID (the last
R beat of a fetch, the B of the record) or the ID becoming idle ends the wait. A wait
that reaches a non-zero ``DRAIN_LIMIT`` means the bus is hung: ``o_client_hung`` rises
(sticky), and the execution sequencer declares the fatal error ``ERR_HUNG`` (report,
``STATUS.FATAL``, fatal interrupt), as for an abort drain past the limit. The limit is
counted from the cycle after the TIMEOUT report reaches the command processor, so a
fetch or record response that never comes becomes fatal within ``WDOG_RD`` (fetch) or
``WDOG_WR`` (record) plus ``DRAIN_LIMIT`` plus a few cycles of report latency. A
TIMEOUT whose response arrived while the report was in flight starts the wait only if
another burst of the ID is still outstanding; that wait then bounds the next response
of the ID, which is itself watched by the ID's timer.

Area
----

A unit layout on this machine allows about 50,000 synthesized cells. Cells, macros, area
and setup slack of both configurations: (README, synthesis table). In the ``make synth``
runs of this tree (cp:1, cp:0; with the FP8 fields) the unit has 7,953 flip-flops at
Sensor-hub and 7,715 at Vision-inference; the worst path runs from the register fields
``i_csr`` into the record sequencer's ``fr_r`` (Sensor-hub, 23 logic levels) and into the
completion writer's ``o_aw_addr`` (Vision-inference, 26 levels); no input-to-output path
exists in either. The descriptor check's failing-check flags ``fail_r`` (the FP8 checks
among them) have +1,657.8 ps (Sensor-hub) and +1,685.1 ps (Vision-inference) in the same
netlists (OpenSTA, paths into those registers).

* The descriptor queue RAM is macros at both configurations (``FORCE_MACRO``, nine
  ``fakeregfile_64x64``, 2,064 um2 of macro area).
* The head is the RAM's held read data (Descriptor queue); the parity check and the
  descriptor check's decode start at the macro output (about 220 ps clock to output
  against a flip-flop's 50 ps).
* The own-report pending registers keep only their kind's varying fields (Own error
  reports).

Candidates for a smaller unit, not made: the record queue and job queues (``ri_fifo``,
flip-flops), the sequencer's layer, stream and task registers (each output register is
reset so that other units read known values while its valid is low), and the
unit-report input registers (all eight reports, registered once, with reset).

Unit boundary
-------------

No combinational path runs from an input of ``ri_cp_top`` to an output (checked with
Yosys: for every output, the combinational input cone after ``proc; flatten`` contains
no input port). Every handshake output is a register or a function of registers
(FIFO counts, state), and ``o_evt`` is registered: its pulses (done, command error,
fatal, injection done) leave one cycle after the event that causes them (a B response,
``i_hung``, a queue write), so ``IRQ_STATUS`` is set one cycle later than the event
cycle. Inputs such as ``i_dma_idle`` or the compute idles feed state registers only.
The two task ports' valids are the OR of the execution sequencer's and the band
sequencer's registered offers, and each port's task the select of their task registers
by the band sequencer's registered valid; the task readies and done pulses feed state
registers only.

Status
------

``o_sts.busy`` from dispatch to record hand-over; ``stopped``; ``fatal``; ``cons_index``;
``dq_count`` (entries in the queue, including the head being checked); ``cur_tag`` (tag
of the last dispatched command); ``bar_load``, ``bar_in``, ``bar_out``, ``bar_store``
(the band sequencer's registered barrier-wait levels; PERF_BAR_* count them).

Assertions
----------

Handshake stability on the fetch address, completion address and data, DMA task (except
withdrawal on abort or fatal), window fill, weight job and post-processor job (except on
flush); queue bounds (entries plus fetches in flight never above ``DQ_DEPTH``, no push
into a full queue, no pop of an empty head); fetch responses only with a fetch
outstanding and RLAST on the expected beat; no DMA task while a layer is valid, no jobs
without a layer; a command's own record is handed over only with no DMA task, no DMA
abort and no layer in progress, and leaves the drain only with DMA and
compute idle; one completion write in flight; flush is a one-cycle pulse; bank barrier
outstanding count at most two. Command overlap: an overlapped dispatch only without a
back command and from a resident compute command, no DMA task while a back command is in
flight, the front record never handed over while a back command is in flight (and no
band-sequencer done or EX_SETTLE then), never two records in one cycle, the back record
only after its last band's done with the post-processor idle (or in EX_REC after an
abort), no back event without a back command; the nest's overlapped start only from
NS_DRAIN with the fill and weight queues empty and a mark waiting, a held front job never
offered, ``back_left`` within the queue count; the band sequencer restarted only from a
resident command whose band is handed out; cover points for an overlapped dispatch, a
back abort and a front command run again. DMA ports: a DMA command's task only on the port of its
direction, each port with one source at a time. Band sequencer: load, store and band
offers stable until taken (except withdrawal on halt or flush), an offer only in its
request state, a done pulse of a band-streaming command's port only while that stage
waits for it, no task for a resident command, buffer states changing only along EMPTY ->
FILL -> FULL -> DRAIN -> EMPTY (input EMPTY -> FULL for a band that loads nothing), band
order and barriers (band ``k`` loaded only after band ``k-2`` is done, handed to the nest
only after its own load and the store of band ``k-2``, stored only after it is done),
one done pulse per band handed out, one command done. Loop nest: a band taken only in
NS_BAND, no completion mark pushed into a full queue, every queued mark ahead of the done
count and within the outstanding jobs, no mark left when the command's jobs are done.
Error handling: a report that belongs to no command
(scrubber, fetch or record TIMEOUT) raises no event for the executing command; every
pending own report is served within its bound (1, 2, 24 and 24 cycles by kind); a
rejected-descriptor or record-write report never merges, a merged report equals the
pending one; the fatal report is a single pulse; one record write outstanding; the
client hang indication is sticky.

Verification status
-------------------

No unit testbench is shipped: the command processor is verified through the top-level
tests. Lint: Verilator ``-Wall`` (with the project waiver file) and slang on
``ri_cp_top`` and on ``ri_npu_top`` for both configurations; Verible format check clean.
Before integration the unit was exercised by a throw-away harness (not kept) with
behavioural AXI, DMA and compute-unit models: DMA, convolution, matrix multiply with two
passes, depthwise with and without the block-row restriction, strided and dilated
convolution, fifteen descriptor rejections, an unreadable descriptor, a FORMAT abort, a
POISONED command, a policy abort, stop and resume, software abort, a full queue and a
queue parity injection, on both configurations and several seeds, with the job streams
compared against a loop-nest model written with plain division and modulo.
The own-report queue and the client response waits of ``ri_cp_err`` were exercised the
same way (throw-away harnesses, not kept): 200,000 cycles of random report pulses at the
rates above, with every report counted out (no rejection or write error lost, merges only
of the fixed-content kinds) and the module's assertions on; and directed waits (response
before the limit, no response, a TIMEOUT with the ID idle, a record B that never comes,
limit 0). At the top level the scrubber case is covered by the ``scrub_ue`` tests (an
uncorrectable word found by the scrubber during DMA stores, with and without
``ERR_POLICY.SPM_UE``); no shipped test yet drives a fetch or record response that never
comes.

The BF16 K-slices, pool jobs and job-FIFO injection of ``ri_cp_nest`` were run in a
throw-away harness (not kept) with its assertions on: a BF16 3 x 3 convolution with
``Cp = 40`` (12 slices of 8 tile columns, ``ci0`` stepping by 32 channels across taps),
a max pool of 20 x 20 outputs and 600 channels (50 jobs with ``pool = 1``: 25 pixel
groups in each of two passes of 128 and 22 entries, ``ch0`` 0 and 512, no fill and no
weight job), and an INJ_FIFO single shot into FIFO 1 (the weight job held back, one
parity report, one ``inj_done``). The descriptor check was run the same way on 16
compute and pool descriptors (BF16 with PWL and residual accepted, BF16 pitch below
``2*Cp`` bytes, every pool code 0x40..0x46, the pool output size, ``ext_io`` on a pool);
its expected codes were not taken from an independent implementation, so this is no
independent test. BF16 and pool commands and FIFO injection are exercised at the top
level by the feature and error-path tests of the test plan chapter.

The band sequencer and the band intake of the nest were run in a throw-away harness of
``ri_cp_top`` (not kept), with the command processor's assertions on, behavioural fetch
and record AXI, a DMA model with both task ports (either one task at a time, ports served
in turn, or a load and a store at the same time; 3 to 53 cycles per task, shortened on
abort) and compute-unit models (random readiness, post-processor done pulses in job order
after the job's last weight job), and the descriptor check of this tree. A band model in
the harness, written with plain multiplication, division and modulo from the dataflow
chapter, gave every expected load and store task (all fields), window fill (``in_base``,
first pixel, pixel count), post-processor job (``out_base``, first pixel, pixel count,
``ch0``) and record status; the harness also checked the barrier order from the event
times (a band's first fill after its load's done, its store after its last job's done,
the load of band ``n+2`` after band ``n``'s last job, the fills of band ``n+2`` after the
store of band ``n``) and each barrier-wait level against its condition rebuilt from the
observed events (never high without its condition in the three cycles before, never low
for more than three cycles of a held condition). Directed commands: 3 x 3 stride 1 with
four bands and a short last band (halo rows), a resident convolution between streaming
commands, 5 x 5 stride 2, a 1 x 1 kernel with padding 2 (first and last bands load
nothing), a software abort after the third band's load followed by a command with two
passes per band, DMA load and store commands, a load with RD_BUS (POISONED, the band
tasks' poison counts not added), a store with WR_BUS (aborted), a pool, one band covering
the whole output, and 7 x 7 stride 2 with one-row bands; and 15 random commands per run
(kernel 1..7, stride 1..2, dilation 1..3, padding 0..6, band rows 1..7, software aborts
and store errors at random bands). Runs: 29 per configuration (25 random seeds, 4
directed with both DMA models and two readiness rates), all passing; before the check's
band decode was in this tree the same runs passed with a harness-only decode. Two
deliberate faults in a copy of the sequencer were caught (the compute stage not waiting
for an empty output buffer: assertion ``a_c_order``; ``bar_in`` on the output buffer's
state: 288 level errors). The band model is the designer's, so this is no independent
test. Yosys (``proc; flatten; memory -nomap``, cone of every output stopping at flip-flops
and memories) finds no input port of ``ri_cp_top`` in the combinational cone of any
output.

At the top level, with the band sequencer in place, the Sensor-hub suite (every ``_s``
test) gave 59 passed and 0 failed besides the known failures of the README, and the
Vision-inference tests ``conv1x1_v``, ``perf_conv1x1_v`` (97.7% utilization, sparse
58.7%), ``err_latency_v`` (12 cycles after a load abort, 11 after a store abort;
Sensor-hub the same), ``err_sw_abort_v`` and ``dma_rand_v`` passed. The band-streaming
tests (``ext_*``, test plan) need the activation window and the post-processor to take the
band bases of ``win_fill_t`` and ``vpp_job_t`` and the register file's ``PERF_BAR_*``;
with those units as they are in this tree only ``ext_model_s`` passes. Together with those
units' band-streaming changes and a DMA engine that runs a load and a store task at the
same time, 18 of the 19 Sensor-hub ``ext`` tests passed; ``ext_poison_s`` failed on the
record's ``poison_count`` (7 against the model's 4: the post-processor's per-write counts;
the band loads' own counts were not added), the same kind of difference as the README's
known ``poison_feat`` failure. At Vision-inference the same combination passed
``perf_ext_v``, ``ext_desc_v`` and the seven ``ext_err`` tests; eight ``ext`` tests failed
only on their own stimulus self-check (reads of undefined scratchpad lanes before the
command runs; no output or record mismatch), ``ext_bf16_v`` stopped on the
post-processor's BF16 alignment assertion, and ``ext_poison_v`` found output lanes
poisoned that the model leaves clean (data equal) and poison counts above the model's. The
band sequencer is in the unit's ``make synth`` runs (README, synthesis table).

Command overlap was run at the top level at Vision-inference only, in a build of the
suite's bench with two private test classes added (not committed): two independent dense
resident 1 x 1 convolutions submitted together, INT8 then INT8 and INT8 then BF16, with
both outputs stored and compared with the reference model and both records checked by the
scoreboard (passing except for the idle-cycle target, see Command overlap), and the same
pair with ``wait_prev = 1`` (passing). With the overlap logic in place the layer, error and
band-streaming tests ``matmul``, ``conv1x1``, ``conv3x3_s2``, ``dw3x3``, ``bf16_matmul``,
``int8_bf16out``, ``residual_int8``, ``err_sw_abort``, ``err_stop``, ``err_latency``,
``err_race_ue``, ``err_wdog_rd``, ``reset_traffic`` and ``ext_err_abort`` passed at
Vision-inference in the same build. ``ovl_err_a_*``, ``ovl_err_b_*``, ``ovl_err_ab_*`` and
``ovl_sw_abort_*`` drive the front-command abort with the replay of the back command, the
deferred abort of the back command, both together, and software abort with two commands
in flight; ``overlap_sw_abort_*`` and ``overlap_defer_abort_*`` drive the last two again
with other stimulus (test plan).

INT4 weights (descriptor fields, checks 0x70..0x73 and 0x5C, layer fields, nest). Lint:
Verilator ``-Wall`` and slang on ``ri_npu_top`` for both configurations, and the Verible
format check, are clean. The INT4 jobs of ``ri_cp_nest`` were run in a throw-away harness
(not kept) of the nest alone, with its assertions on, random fill, weight-job and
post-processor readiness and post-processor done pulses 3 to 23 cycles after each job:
a loop-nest model in the harness, written with plain division and modulo from the
dataflow chapter, gave every expected weight job (``pg_first``, ``pg_last``, ``kc0``,
``br_base``, ``br_cnt``, ``br_lo``, ``br_hi``, ``gend``, ``grp``, the depthwise union
included), post-processor job (``nent``, ``ch0``, ``npix``) and window fill (``ky0``,
``kx0``, ``ci0``). Per run 182 commands: for each ``wt_gsel`` 0..3 a 3 x 3 convolution
(W4A8 and W4A16), a matrix multiply of several passes, depthwise layers with ``Cp`` 100
(W4A8 and W4A16), 24 (groups across taps, 5 x 5) and 260 (two passes); four non-INT4
layers; 150 random commands (mode, kernel 1..5, 1 to 300 input channels, up to
``4E + 40`` output channels, INT8 or BF16, INT4 in three of four). Seeds 1 to 5 passed
in both configurations. Three deliberate faults in a copy were caught: the union not
applied (harness mismatches), the group-end mask one ``gsel`` too small (assertion
``a_grp_index``), passes of ``E`` block rows with INT4 (assertion ``a_int4_pass``). The
loop-nest model is the designer's, so this is no independent test.

At the top level the test ``desc_int4`` (class ``ri_test_desc_int4``; its entries in the
test list and the test factory are not part of this change) sends 25 INT4 descriptors, each
with the code and word it must fail written from the formats chapter (the reference
model must give the same, and the records are compared in full with the model's): every
code 0x70..0x73 and 0x5C, their order among themselves and after the BF16 alignment and
shape checks, the reserved INT4 fields, and boundaries that must pass every INT4 check
(a table ending at the scratchpad end, ``scale_pitch = 8*NG``, ``NG = 511``, ``wt_gsel = 3``;
made band-streaming commands with ``band_rows = 0`` so that they fail 0x50). On Sensor-hub
it passed with the existing tests ``desc_err_s``, ``desc_bf16_s``, ``err_desc_s``,
``ext_desc_s``, ``ext_err_desc_s``, ``matmul_s``, ``conv_rand_s``, ``dw3x3_s``, ``dw_rows_s``,
``bf16_dw_s``, ``bf16_int8out_s``, ``pool_bf16_s``, ``ext_dw3x3_s`` and ``overlap_rand_s``
(15 passed, 0 failed). A revision that differed only in where the check's flag codes are
declared also passed ``conv3x3_s1_s``, ``bf16_matmul_s``, ``bf16_conv3x3_s2_s``,
``bf16_conv7x7_s``, ``int8_bf16out_s``, ``act_bf16_s``, ``residual_bf16_s``,
``pool_int8_s``, ``pool_stall_s``, ``pool_k4to7_int8_s``, ``pool_k4to7_bf16_s``,
``ext_conv3x3_s1_s``, ``ext_matmul_s``, ``overlap_dep_s``, ``overlap_sw_abort_s`` and
``overlap_defer_abort_s`` (31 passed, 0 failed in that run; its Vision-inference build
was stopped by the compiler running out of memory). On Vision-inference, with the final
RTL of this change, ``desc_int4_v``, ``desc_bf16_v``, ``desc_err_v``, ``ext_desc_v``,
``matmul_v``, ``dw3x3_v``, ``dw_block_v``, ``bf16_dw_v``, ``bf16_int8out_v``, ``pool_bf16_v``
and ``perf_conv1x1_v`` passed (11 passed, 0 failed). These runs
used the reference model's INT4 descriptor fields and checks, which are not part of this
change; the test bench does not compile against the model without them (the model's
reserved-bit mask names fields that the shared package now calls ``scale_base`` and
``scale_pitch``). No INT4 command was
executed in these runs (no accepted INT4 descriptor is submitted). The statement that the INT4
checks add no check cycle follows from the state machine, which has no added state, and
from assertion ``a_mul_done`` (the product is complete when CK_SUM reads it); no cycle
count was measured. The INT4 additions are in the unit's ``make synth`` runs (README,
synthesis table).

FP8 fields (word 0 [15:10], checks 0x78..0x7A, layer fields). Lint (``make lint``:
Verilator ``-Wall`` and slang on ``ri_npu_top`` for both configurations, the Verible format
check, the C driver with ``-Wall -Wextra -Werror``, the mutant table) is clean;
``ri_cp_check`` has 565 lines of logic (count above). A throw-away harness (not kept) of
``ri_cp_check`` alone, built for both configurations, sent 32 descriptors, each with the
code and word or the layer fields it must give typed from the formats chapter: every
accepted combination of the six bits named there (format pairs, E5M2 output saturating
and to infinity, FP8 output of INT8 operands), each format bit without its enabling
field (0x02, word 0), the six bits on a DMA and on a pool command (0x02), 0x78..0x7A and
their order among themselves, after a reserved bit of word 1 and before 0x21 and 0x60,
odd bases and pitches of FP8 tensors accepted, the ``in_pix_pitch`` minimum of ``Cp``
bytes, and a band-streaming FP8 output with ``out_pix_pitch = out_c`` (accepted) and
``2*out_c`` (0x51); it checked ``fp_acc``, ``ks_cols`` and ``dtype`` of every accepted
command. All 32 passed in both configurations; two wrong expectations planted in a copy
of the harness were both reported. The expectations are the designer's, so this is no
independent test. At the top level the reference model still treats the bits as
reserved and no test sets them in a compute descriptor, so no FP8 command ran: every
Sensor-hub top-level test (``dv/bin/runtests.py --filter '_s$' --jobs 2``, fixed seeds of
the test lists) gave 163 passed, 0 failed and the four known failures
``err_fifo_ctrl_cplb_s``, ``err_fifo_data_cplb_s``, ``err_race_count_s`` and
``spmerr_burst_s`` (README, Known issues). The Vision-inference top-level tests were not
run.

Execution sequencer split and area changes. Logic lines per module (without comments,
blank lines and the assertion block): ``ri_cp_exec`` was 655 before the split; now
``ri_cp_exec`` 442, ``ri_cp_rec`` 318, ``ri_cp_ev`` 47. ``ri_cp_check`` (551) is under
600 and was not split. ``ri_cp_nest`` grew to 605 lines of logic (non-blank, non-comment
lines before the assertions, declarations included; 725 in all) and is split into
``ri_cp_nest`` (the state machine, positions, slice fields, band registers and
completion marks, last-pass flag, buffer and bank alternation: 428 by the same count)
and ``ri_cp_nest_jobq`` (the three job FIFOs with their parity, injection and reports,
the bank barrier, the group and job counters, the overlap hold: 205); the moved logic is
unchanged, the two state updates of the nest's state register merged into one
condition, and the assertions went with the signals they check. No equivalence run was
made of this split; it was run at the top level (Sensor-hub list under Command overlap
below). Equivalence of the split: Yosys
``equiv_make``, ``equiv_simple -seq 5`` and ``equiv_induct`` on ``ri_cp_top`` (through
its synthesis wrapper, ``proc; flatten; memory_map``) of the tree before and after the
split, with the moved registers' names mapped back, every output and register matched:
all 50,946 equivalence points proven at Sensor-hub, so no port of ``ri_cp_top``
changed in any cycle there. At Vision-inference the same check (89,068 points, the
queue's macro models included as flip-flops) was stopped unfinished, with 68,007 points
proven and none failed, when the machine ran short of memory: it is not a proof. The
queue and own-report changes change registers, so they have no such proof: the descriptor queue's proof (``make formal``
tasks ``sensor``, ``vision``, ``cover``) and its harness simulation pass with the two
harness lines that name the RAM branch and the former head register changed (the
harness is outside this unit's files); the own-report change is covered by the
assertions on the fixed fields and by the top-level tests. Lint: Verilator ``-Wall`` and
slang on ``ri_npu_top`` for both configurations and the Verible format check, clean. At
the top level, Sensor-hub, every test named ``desc_*``, ``err_*``, ``ext_*``,
``int4_*``, ``ovl*``, ``overlap*``, ``rand*``, ``conv*`` and ``matmul*`` (91 tests): 90
passed, 0 failed, and the known failure ``err_race_count_s`` (race not provoked, as
before). The Vision-inference subset (``perf_conv1x1_v``, ``perf_overlap_v``,
``desc_*_v``, ``rand_v``, ``int4_ovl_v``) did not run: its build was terminated (signal 15)
while the machine had no memory left, and a second attempt waited 50 minutes for a build
slot with enough free memory and was withdrawn. The rest of the Sensor-hub suite was not
run either (the same wait).

Command overlap with the decoder's preload, and the nest split, on the RTL that added
them, with the weight stream decoder of the same tree and the top level's two connections of
``o_wsd_pre_valid`` and ``o_wsd_pre_layer`` to the decoder: Sensor-hub ``ovl_err_a_s``,
``ovl_err_b_s``, ``ovl_sw_abort_s``, ``ovl_err_ab_s``, ``overlap_sw_abort_s``,
``overlap_defer_abort_s``, ``overlap_dep_s``, ``overlap_rand_s``, ``int4_ovl_s`` (all four
pairs overlapped, by 48, 55, 46 and 35 cycles), ``matmul_s``, the ten ``conv*_s``,
``dense_int8_s``, ``sparse_mix_s``, the four ``err_fmt_*_s``, ``err_desc_s``,
``err_fifo_ctrl_s``, ``int4_matmul_a8_s``, ``int4_conv3x3_a16_s`` and ``wt_reload_s``: 29
passed, 0 failed (``dv/bin/runtests.py``, run twice on the same tree). Lint (Verilator
``-Wall`` on ``ri_npu_top``, both configurations) is clean with those connections. The
Vision-inference tests (``perf_overlap_v``, ``int4_ovl_v``, ``perf_conv1x1_v``,
``perf_bf16_v``, ``perf_int4_a8_v``, ``perf_int4_a16_v``, ``overlap_*_v``, ``ovl_*_v``)
did not run: their build was stopped twice by the machine's memory limit (the compiler
killed, signal 9), so each counted as failed, not run, on that RTL; on this tree they run
in ``make test`` (README, Measured results and Known issues).

Known limitations
-----------------

* Two overlapped resident commands leave the MAC array idle above the 64-cycle target at
  Vision-inference (``perf_overlap_v``, ``make test``: README, Measured results and
  Known issues).

* A report reaches the command processor a fixed number of cycles after its detection
  except when a unit queues it (scratchpad bank report queues, accumulator report queue):
  the overlap waits for the accumulator's queue to be empty, but a scratchpad report of
  the earlier command's last reads that waits more than two cycles in its bank queue
  after the front units went idle is charged to the later command.

* ``DCHK_K_RANGE`` is not in the formats chapter's list of checks.
* The barrier-wait levels are registered: each waiting cycle is reported one cycle
  later, so a ``PERF_BAR_*`` count read during a command may lag by one cycle.
* INT4 K-slices narrower than the window (Vision-inference W4A8 with ``G = 32``: 8 tile
  columns) keep the window fill of a full buffer: each fill reads ``WIN_CH`` channels of
  which ``4*KS`` are used, so such a layer has twice the fills of the INT8 layer with
  half the array work per fill, and may be bound by the window fills. Not measured.
* The depthwise union of a ``gend`` job is an interval: when a weight group's K-slices
  cross a tap boundary (``Cp`` not a multiple of ``G``) it holds block rows that had no
  tile in the group, each costing a null tile (one marker cycle) in the decoder.
