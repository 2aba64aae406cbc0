Data formats
============

This chapter fixes every memory format that software, the reference model and the RTL
share. All multi-byte fields are little-endian. Bit ``[7:0]`` of a word is its lowest
byte. The SystemVerilog package ``ri_pkg`` declares the same layouts as packed structs
(``dma_desc_t``, ``cmp_desc_t``, ``cpl_rec_t``, ``tile_hdr_t``, ``brow_ptr_t``,
``ch_param_t``); where this text and the package disagree, the package is wrong.

Weight image (BBCSR)
--------------------

The format follows "Acceleration of Engineering & Scientific Applications using Trivial
Operand Processing", chapter 6.2 (bitmap block compressed sparse row). A weight matrix
has ``M`` rows (output channels) and ``K`` columns (reduction elements). It is cut into
4 x 4 tiles: ``BR = ceil(M/4)`` block rows and ``KC = ceil(K/4)`` tile columns. Rows and
columns beyond ``M`` and ``K`` are zero.

The image starts at ``wt_base`` (4-byte aligned) and holds four arrays back to back:

============== ======================================= ================================
array          offset from wt_base                     entry
============== ======================================= ================================
pointers       0                                       ``BR+1`` entries of 8 bytes
headers        ``P = 8*(BR+1)``                        ``wt_tiles`` entries of 4 bytes
column indices ``C = P + 4*wt_tiles``                  ``wt_tiles`` entries of 2 bytes
values         ``V = C + 2*wt_tiles`` rounded up to 4  ``wt_val_bytes`` bytes
============== ======================================= ================================

* Pointer entry ``b``: bytes 0-3 the index of block row ``b``'s first stored tile, bytes
  4-7 the byte offset (from ``V``) of its first value. Entry ``BR`` closes the last block
  row: ``{wt_tiles, wt_val_bytes}``. Any block row is fetched in place from its pointer.
* Header: pattern in bits ``[15:0]``, count in bits ``[31:16]``. Element ``(r, c)`` of
  the tile (``r`` the row within the block row, ``c`` the column within the tile
  column) is present when pattern bit ``15 - (4r + c)`` is set.
* Column index: the tile column (units of 4 K elements), strictly increasing within a
  block row.
* Values: each stored tile's non-zeros in increasing element index ``4r + c``
  (row-major), INT8 one byte each, BF16 two bytes each, tile after tile, no padding.
* All-zero tiles are absent. Dense weights are stored with pattern ``0xFFFF`` and count
  16 in every tile.

INT4 weights (compute with ``wt_int4 = 1``). The image is the same except for the value
bytes: INT4 values (two's complement, -8..7) are packed two per byte, low nibble first,
in bitmap order; each tile's values start on a byte boundary, so a tile of ``count``
non-zeros takes ``ceil(count/2)`` bytes and an odd count leaves the high nibble of its last
byte zero and uncounted (the decoder ignores it). Value offsets of the block-row pointers
count bytes. Headers, column indices, pointers and every format check keep their meaning,
with a tile's value byte count ``ceil(count/2)``. A zero nibble is a legal stored value
(as a zero INT8 value is). The weights of output channel ``m`` and K element ``k`` are
scaled per weight group: group ``g`` is the ``G`` consecutive K elements
``g*G .. g*G+G-1`` of the K ordering below, ``G = 32 << wt_gsel`` (32, 64, 128 or 256),
and ``NG = ceil(K/G)`` groups per output channel (the last group may be short).

Scale table (INT4). One BF16 scale per output channel and weight group, in the
scratchpad at ``S = 256*scale_base``: the record of block row ``b`` and group ``g`` is
8 bytes at ``S + b*scale_pitch + 8*g`` and holds the scales of channels ``4b .. 4b+3``
(channel ``4b + r`` in bytes ``2r .. 2r+1``). Records of channels ``>= M`` are read and
their scales do not matter. ``scale_pitch`` is a multiple of 8 and at least ``8*NG``, so
a record is one aligned 64-bit sub-word, and a poisoned sub-word poisons its four scales.
The table spans ``[S, S + (BR-1)*scale_pitch + 8*NG)``.

K ordering. For a convolution ``K = kh*kw*Cp`` with ``Cp = in_c`` rounded up to a
multiple of 4, and ``k = tap*Cp + ci`` with ``tap = ky*kw + kx``. Padding channels
``ci >= in_c`` have zero weight. A matrix multiply is the 1 x 1 case. Depthwise weights
are the block-diagonal ``M = C`` by ``K = kh*kw*Cp`` matrix: output channel ``m`` has
non-zeros only at ``k = tap*Cp + m``, so block row ``b`` has at most one tile per tap,
at tile column ``tap*Cp/4 + b``.

Format checks. The weight stream decoder checks every tile it reads and every pointer it
loads. A failed check aborts the command with error class ``FORMAT``; ``err_info``
carries ``{block row [31:16], tile position in the block row [15:4], check [3:0]}`` and
``err_addr`` the scratchpad byte address of the failing header or pointer.

============ ==== ==================================================================
check        code condition that fails
============ ==== ==================================================================
POPCOUNT     1    ``popcount(pattern) != count``
ZERO_COUNT   2    ``count == 0``
COL_RANGE    3    column index ``>= KC``
COL_ORDER    4    column index not greater than the previous one of the block row
PTR_ORDER    5    pointer ``b+1`` tile index or value offset below pointer ``b``
PTR_BOUND    6    a pointer's tile index above ``wt_tiles`` or value offset above
                  ``wt_val_bytes``
VAL_BYTES    7    the counts of a block row's tiles do not add up to the difference of
                  its two value offsets (INT8: bytes; BF16: bytes / 2, and an odd
                  difference fails; INT4: the sum of ``ceil(count/2)`` over the tiles
                  against the byte difference)
POISON       8    a pointer, header or column index was read poisoned (it cannot be
                  trusted, so the command aborts; poisoned values only poison products)
============ ==== ==================================================================

A check is made when the decoder reads the item; a tile that fails is not delivered, but
tiles of the same block row delivered before it have already been scheduled.

Descriptors
-----------

A descriptor is 64 bytes (16 words). Word 0 is common:

======== ========= ==============================================================
bits     field     meaning
======== ========= ==============================================================
[7:0]    opcode    ``0x01`` DMA, ``0x02`` compute, ``0x03`` pool; others: DESC error
[8]      irq_en    raise ``IRQ_STATUS.DONE`` when the completion record is written
[9]      wait_prev compute: wait for every write of the earlier commands before the
                   first read (see Command overlap); other opcodes always wait
[15:10]  --        compute: the six FP8 fields (FP8 layers, below); DMA and pool: must
                   be zero
[31:16]  tag       copied to the completion record
======== ========= ==============================================================

DMA (opcode 0x01): a 3-D copy between external memory and the scratchpad.

===== ======== ================ ==================================================
word  bits     field            meaning
===== ======== ================ ==================================================
1     [0]      dir              0: load (external to scratchpad), 1: store
2     [31:0]   ext_addr[31:0]   external byte address, any alignment
3     [7:0]    ext_addr[39:32]
4     [19:0]   spm_addr         scratchpad byte address, any alignment
5     [15:0]   row_bytes        bytes per row, >= 1
5     [31:16]  rows             rows per plane, >= 1
6     [15:0]   planes           planes, >= 1
7     [31:0]   ext_row_stride   bytes between row starts, external side
8     [31:0]   ext_plane_stride bytes between plane starts, external side
9     [19:0]   spm_row_stride   bytes between row starts, scratchpad side
10    [19:0]   spm_plane_stride bytes between plane starts, scratchpad side
===== ======== ================ ==================================================

Compute (opcode 0x02) and pool (opcode 0x03):

===== ======== ============= =======================================================
word  bits     field         meaning
===== ======== ============= =======================================================
1     [1:0]    mode          compute: 0 matrix multiply, 1 convolution, 2 depthwise;
                             pool: 0 max, 1 average
1     [2]      wt_int4       compute: INT4 weights with per-group BF16 scales (above);
                             activations stay ``dtype`` (W4A8 or W4A16)
1     [5:3]    wt_gsel       with ``wt_int4``: group size ``G = 32 << wt_gsel``, 0..3
1     [8]      dtype         0 INT8, 1 BF16 operands
1     [9]      out_fmt       0 INT8 output (requantized), 1 BF16 output
1     [11:10]  act           0 none, 1 ReLU, 2 clipped ReLU, 3 PWL table
1     [12]     residual_en   add the residual tensor at ``res_base``
1     [13]     ext_io        input and output in external memory (band streaming)
1     [16:14]  kh            kernel height 1..7
1     [19:17]  kw            kernel width 1..7
1     [21:20]  stride        1 or 2 (both directions)
1     [25:22]  dil           dilation 1..8 (both directions)
1     [28:26]  pad_top       rows of padding above the input, 0..6
1     [31:29]  pad_left      columns of padding left of the input, 0..6
2     [19:0]   in_base       scratchpad address of input pixel (0, 0), channel 0
3     [15:0]   in_h          input rows
3     [31:16]  in_w          input columns
4     [15:0]   in_c          input channels
4     [31:16]  in_pix_pitch  bytes between horizontally adjacent input pixels
5     [19:0]   in_row_pitch  bytes between input rows
6     [19:0]   out_base      scratchpad address of output pixel (0, 0), channel 0
7     [15:0]   out_h         output rows
7     [31:16]  out_w         output columns
8     [15:0]   out_c         output channels ``M``
8     [31:16]  out_pix_pitch bytes between horizontally adjacent output pixels
9     [19:0]   out_row_pitch bytes between output rows
10    [19:0]   wt_base       weight image base (4-byte aligned)
11    [19:0]   wt_tiles      stored tiles in the image
12    [19:0]   wt_val_bytes  bytes in the value array
13    [19:0]   param_base    per-channel parameter records (16-byte aligned)
13    [31:20]  scale_base    with ``wt_int4``: scale table address in 256-byte units
14    [19:0]   res_base      residual tensor (output layout, output pitches)
14    [31:20]  scale_pitch   with ``wt_int4``: bytes between block rows' scale records
15    [15:0]   pad_value     value of padding positions (INT8 or FP8 in [7:0])
===== ======== ============= =======================================================

Reserved bits must be zero; ``wt_gsel``, ``scale_base`` and ``scale_pitch`` are reserved
unless ``wt_int4`` is set, and ``wt_int4`` is reserved in a pool command. Activation tensors are stored HWC: input element
``(y, x, c)`` is at ``in_base + y*in_row_pitch + x*in_pix_pitch + c*e`` with ``e`` the
element size (1 INT8 or FP8, 2 BF16), output likewise.
BF16 tensors are element-aligned: with BF16 operands the input base and pitches (and
``ext_in`` with ``ext_io``) and the weight image base are even; with BF16 output the
output base and pitches (and ``ext_out``) and, with ``residual_en``, the residual base
are even. The descriptor check rejects each misaligned base or pitch with its own code
(below); band buffers are 256-byte aligned by their encoding.

Command overlap. A compute command (opcode 0x02, ``ext_io = 0``) that follows a compute
command with ``ext_io = 0`` and has ``wait_prev = 0`` may start its first slot groups while
the earlier command's last accumulator bank drains through the post-processor; its
reads may then see scratchpad words that the earlier command has not yet written.
Software sets ``wait_prev`` on a command that reads anything an earlier command writes (its
input, weights, parameters or residual); with ``wait_prev = 1`` the command starts only
after the earlier command's completion record has been taken, as every DMA, pool and
band-streaming command does. Records are still written in ring order, and a command's
record still waits for every write it issued (dataflow chapter, Command overlap).

Band streaming (compute with ``ext_io = 1``). The input and output tensors are in
external memory and stream through two input and two output buffers in the scratchpad
(dataflow chapter, Band streaming). The weight image, the parameter records (and the
activation table) and, with ``residual_en``, the residual tensor stay resident in the
scratchpad: a DMA command loads them before the compute command, and commands run in
order. These fields change meaning or become defined; with ``ext_io = 0`` the bits
marked ``[31:20]`` and word 15 ``[31:16]`` are reserved:

===== ======== ============== ======================================================
word  bits     field          meaning with ``ext_io = 1``
===== ======== ============== ======================================================
2     [31:0]   ext_in[31:0]   external byte address of input pixel (0, 0), channel 0
                              (``in_base`` is not used)
15    [23:16]  ext_in[39:32]
6     [31:0]   ext_out[31:0]  external byte address of output pixel (0, 0), channel 0
                              (``out_base`` is not used)
15    [31:24]  ext_out[39:32]
5     [31:20]  in_buf         scratchpad address of input buffer 0 in 256-byte units;
                              input buffer 1 follows it at ``256*(in_buf + in_buf_size)``
10    [31:20]  in_buf_size    bytes per input buffer in 256-byte units, >= 1
9     [31:20]  out_buf        scratchpad address of output buffer 0 in 256-byte units;
                              output buffer 1 follows it
11    [31:20]  out_buf_size   bytes per output buffer in 256-byte units, >= 1
12    [31:20]  band_rows      output rows per band, >= 1 (the last band may be shorter)
===== ======== ============== ======================================================

External input element ``(y, x, c)`` is at ``ext_in + y*in_row_pitch + x*in_pix_pitch +
c*e``, external output element at ``ext_out + y*out_row_pitch + x*out_pix_pitch + c*e``,
with the descriptor's pitches. In a buffer the rows of a band keep the same pitches,
starting at the buffer's base (dataflow chapter). The output pixels are dense
(``out_pix_pitch = out_c*e``), so a stored output row is the ``out_w*out_pix_pitch``
bytes of its pixels and the bytes between rows in external memory are not written.
The residual tensor is addressed as for a resident command: ``res_base + y*out_row_pitch
+ x*out_pix_pitch + c*e``, in the scratchpad.

Descriptor checks (any failure: DESC error, the command is not executed):

* opcode known, reserved bits zero (the band-streaming fields count as reserved when
  ``ext_io = 0``, the FP8 format bits without their enabling fields), ``ext_io == 0`` for
  a pool command;
* FP8 combinations (compute), codes 0x78..0x7A (FP8 layers, below), before every check
  that follows;
* DMA: ``row_bytes, rows, planes >= 1``; the scratchpad extent
  ``spm_addr + (planes-1)*spm_plane_stride + (rows-1)*spm_row_stride + row_bytes`` is
  at most the scratchpad size;
* compute: ``kh, kw`` in 1..7, ``stride`` in {1, 2}, ``dil`` in 1..8,
  ``in_h, in_w, in_c, out_h, out_w, out_c >= 1``; matrix multiply has
  ``kh = kw = stride = dil = 1`` and no padding; depthwise has ``out_c == in_c``;
  ``out_h == floor((in_h + 2*pad_top - dil*(kh-1) - 1) / stride) + 1`` and likewise
  for the width with ``pad_left`` (padding is symmetric); ``in_pix_pitch`` at least
  ``Cp`` elements (``2*Cp`` bytes for BF16, ``Cp`` bytes for INT8 and FP8); every
  combination of ``dtype``, ``out_fmt``, ``act`` and ``residual_en`` is allowed;
* pool: ``mode`` 0 (max), 1 (average) or 2 (global average); ``in_c == out_c``;
  ``out_fmt == dtype``; ``residual_en == 0``; ``dil == 1``; modes 0 and 1 check
  ``kh``, ``kw``, ``stride`` and the output size formula as a convolution does;
  mode 2 has ``kh = kw = stride = 1``, no padding and ``out_h = out_w = 1`` (its window
  is the whole ``in_h x in_w`` plane);
* BF16 element alignment (compute and pool), after the checks above and before the
  band-streaming checks, in this order: with ``dtype`` = 1, ``in_base`` (``ext_io = 0``),
  ``in_pix_pitch``, ``in_row_pitch``, ``wt_base`` (compute) and ``ext_in``
  (``ext_io = 1``) even; with ``out_fmt`` = 1, ``out_base`` (``ext_io = 0``),
  ``out_pix_pitch``, ``out_row_pitch``, ``res_base`` (``residual_en``) and ``ext_out``
  (``ext_io = 1``) even; each has its own check code (command processor chapter);
* INT4 weights (compute with ``wt_int4``), after the BF16 element alignment and before
  the band-streaming checks, in this order (command processor chapter, codes 0x70..0x73):
  ``wt_gsel <= 3``; ``scale_pitch`` a multiple of 8 (a misaligned table); ``scale_pitch >=
  8*NG`` (rows of the table would overlap; this bounds ``NG`` by 511); the table end
  ``S + (BR-1)*scale_pitch + 8*NG`` at most the scratchpad size;
* band streaming (compute with ``ext_io``), after the checks above, in this order:
  ``band_rows >= 1``; ``out_pix_pitch == out_c*e``; ``in_w*in_pix_pitch`` and
  ``out_w*out_pix_pitch`` at most 65535 (a DMA row); each buffer pair inside the
  scratchpad with a non-zero size (``256*(in_buf + 2*in_buf_size)`` at most the
  scratchpad size, likewise for the output); a band fits its buffer:
  ``min(in_span, in_h) * in_row_pitch <= 256*in_buf_size`` with
  ``in_span = (band_rows-1)*stride + dil*(kh-1) + 1``, and
  ``min(band_rows, out_h) * out_row_pitch <= 256*out_buf_size``; the input buffer region
  ``[256*in_buf, 256*(in_buf + 2*in_buf_size))`` and the output buffer region do not
  overlap each other, nor the weight image ``[wt_base, V + wt_val_bytes)``, nor the
  parameter records ``[param_base, param_base + 16*out_c)`` (``+ 512`` bytes of table
  with ``act = 3``), nor, with ``residual_en``, the residual tensor
  ``[res_base, res_base + (out_h-1)*out_row_pitch + out_w*out_pix_pitch)``, nor, with
  ``wt_int4``, the scale table (code 0x5C, after 0x5B). Ranges are
  half-open and computed without wrapping (``V`` here is
  ``wt_base + 8*(BR+1) + 6*wt_tiles`` rounded up to 4, not a 20-bit address); a buffer
  region is the whole pair of buffers, also for a layer of one band. In
  ``out_pix_pitch == out_c*e``, ``e`` is the output element size (2 with ``out_fmt = 1``,
  1 with ``out_fmt = 0``, INT8 or FP8 output, whatever ``dtype``). The band-streaming fields are fields only
  in a compute command with ``ext_io = 1``: in a pool command they are reserved whatever
  ``ext_io`` says, so a pool command with one of them set fails the reserved-bit check
  before the ``ext_io`` check. A layer whose band does not fit is rejected here; it never
  hangs.

FP8 layers
----------

FP8 operands and FP8 outputs are a feature of the next release: the fields, storage and
checks below are the specification the units are built to. The command processor takes
the fields, makes the checks below and hands them to the units in the layer fields
(command processor chapter). The formats are
those of the OCP 8-bit floating point specification: E4M3 (1 sign, 4 exponent, 3 fraction
bits, bias 7, no infinity, maximum 448) and E5M2 (1 sign, 5 exponent, 2 fraction bits,
bias 15, IEEE-style infinities and NaNs, maximum 57344); the numerics chapter (FP8)
gives their values.

Fields. They use the six reserved bits ``[15:10]`` of descriptor word 0, which become
fields of a compute command only; in a DMA or pool command they stay reserved (FP8
pooling is not specified). A format bit is 0 for E4M3 and 1 for E5M2.

======== ========= ==============================================================
bits     field     meaning (compute command, word 0)
======== ========= ==============================================================
[10]     fp8       FP8 operands: activations and weights are FP8 values, one byte
                   each; ``dtype`` and ``wt_int4`` must be 0
[11]     act_e5m2  with ``fp8``: activation format, 0 E4M3, 1 E5M2
[12]     wt_e5m2   with ``fp8``: weight format, 0 E4M3, 1 E5M2 (any pair with
                   ``act_e5m2``)
[13]     out_fp8   FP8 output, one byte per element; ``out_fmt`` must be 0
[14]     out_e5m2  with ``out_fp8``: output format, 0 E4M3, 1 E5M2
[15]     e5m2_inf  with ``out_fp8`` and ``out_e5m2``: 0 an E5M2 overflow saturates to
                   the largest finite value, 1 it becomes infinity
======== ========= ==============================================================

``act_e5m2`` and ``wt_e5m2`` are reserved unless ``fp8`` is set, ``out_e5m2`` unless
``out_fp8`` is set, and ``e5m2_inf`` unless both ``out_fp8`` and ``out_e5m2`` are set (an
E4M3 output always saturates). The output format of a layer is INT8 (``out_fmt = 0``,
``out_fp8 = 0``), BF16 (``out_fmt = 1``), E4M3 or E5M2 (``out_fp8 = 1``), for every
operand type: INT8, BF16, INT4 weights and FP8 operands all may write any of the four.

Storage. An FP8 value is one byte (sign in bit 7) wherever a value is stored:

* weight image: the value array holds one byte per non-zero in bitmap order, tile after
  tile, no padding, exactly as INT8 values; value offsets count bytes, and the VAL_BYTES
  check compares the sum of a block row's counts with its byte difference (as for INT8).
  Headers, column indices, pointers and the other format checks are unchanged. Every
  byte is a legal stored value (zeros, NaNs and, in E5M2, infinities included): the
  bitmap, not the value, decides what is stored;
* activation tensors (input, output and residual): HWC with element size ``e = 1`` for an
  FP8 input (``fp8``) or output (``out_fp8``), so the address rules, the ``in_pix_pitch``
  minimum of ``Cp`` bytes and the band-streaming rule ``out_pix_pitch == out_c*e`` are
  those of INT8 elements, and the BF16 alignment checks do not apply. The residual tensor
  of an FP8 output holds values of the output format (``out_e5m2``);
* pad value: ``pad_value[7:0]`` is the FP8 byte, in the activation format, read at every
  padding position; ``pad_value[15:8]`` is not used (as for INT8). Software writes 0x00
  for zero padding; any byte is accepted (a NaN pad gives NaN products).

Parameter records. A layer with FP8 operands has binary32 accumulators, so its records
take the meaning given for BF16 operands (FP32 bias, FP32 scale). An FP8 output reads the
BF16-output record (``ri_pkg::ch_param_bf16_t``: FP32 bias, FP32 scale, BF16 clipped-ReLU
bounds) and, with ``act = 3``, the BF16 activation table entries, whatever the operand
type.

Descriptor checks. The FP8 combination checks are made for a compute command right after
the reserved-bit and ``ext_io`` checks (codes 0x02 and 0x03) and before every other check,
in this order; ``err_info`` names word 0:

====== =================== ==== ====================================================
code   name                word condition that fails
====== =================== ==== ====================================================
0x78   DCHK_FP8_DTYPE      0    ``fp8`` with ``dtype = 1`` (an operand is either
                                BF16 or FP8)
0x79   DCHK_FP8_INT4       0    ``fp8`` with ``wt_int4 = 1`` (INT4 weights take
                                INT8 or BF16 activations only)
0x7A   DCHK_FP8_OUT_FMT    0    ``out_fp8`` with ``out_fmt = 1`` (the output is
                                either BF16 or FP8)
====== =================== ==== ====================================================

A format bit set without its enabling field (``act_e5m2`` or ``wt_e5m2`` without
``fp8``, ``out_e5m2`` without ``out_fp8``, ``e5m2_inf`` without both) and any of the six
bits in a DMA or pool command fail the reserved-bit check (0x02, word 0). Every other
combination of ``fp8``, ``act_e5m2``, ``wt_e5m2``, ``out_fp8``, ``out_e5m2``,
``e5m2_inf``, ``act`` and ``residual_en`` is a valid compute command.

Completion record. ``nz_macs`` counts one per FP8 product, as for BF16 (bitmap scheduler
chapter): a stored non-zero weight counts once per pass, pixel group and pixel lane.

Per-channel parameters
----------------------

Compute and pool commands read one 16-byte record per output channel ``m`` at
``param_base + 16*m``. Its layout depends on the output format (numerics chapter gives
the arithmetic). A layer with INT4 weights has binary32 accumulators, so its records
take the meaning given for BF16 operands (FP32 bias, FP32 scale), whatever ``dtype``:

INT8 output (``out_fmt = 0``, ``ri_pkg::ch_param_t``):

====== ========= ================================================================
bytes  field     meaning
====== ========= ================================================================
0-3    bias      INT32 bias (INT8 operands) or FP32 bias (BF16 operands)
4-7    mult      signed 32-bit multiplier (INT8 operands) or FP32 scale (BF16)
8      shift     right shift 0..63 in bits [5:0] (INT8 operands only)
9      out_zp    output zero point (signed INT8)
10     clip_lo   clipped-ReLU lower bound (signed INT8)
11     clip_hi   clipped-ReLU upper bound (signed INT8)
12-13  res_mult  signed 16-bit residual multiplier
14     res_shift residual right shift 0..31 in bits [4:0]
15     res_zp    residual zero point (signed INT8)
====== ========= ================================================================

BF16 output (``out_fmt = 1``, ``ri_pkg::ch_param_bf16_t``):

====== ========= ================================================================
bytes  field     meaning
====== ========= ================================================================
0-3    bias      INT32 bias (INT8 operands) or FP32 bias (BF16 operands)
4-7    scale     FP32 output scale
8-9    clip_lo   clipped-ReLU lower bound (BF16)
10-11  clip_hi   clipped-ReLU upper bound (BF16)
12-15  --        reserved
====== ========= ================================================================

Activation table (``act = 3``): 64 entries of 8 bytes (``ri_pkg::pwl_ent_t``) at
``param_base + 16*out_c`` (directly after the last record), read once per command:

====== ========= ================================================================
bytes  field     meaning
====== ========= ================================================================
0-1    bp        breakpoint: INT16 (INT8 output) or BF16 (BF16 output); entry 0's
                 is ignored
2-3    slope     signed Q8.8 (INT8 output) or BF16 (BF16 output)
4-5    offset    INT16 (INT8 output) or BF16 (BF16 output)
6-7    --        reserved
====== ========= ================================================================

Completion records and rings
----------------------------

Software writes descriptors into a ring of ``2^RING_SIZE`` 64-byte slots at
``RING_BASE``, then advances ``RING_PROD`` (modulo 2^16, the doorbell). The block
fetches slot ``i mod 2^RING_SIZE`` for every index ``i`` from ``RING_CONS`` up to
``RING_PROD``, executes the commands in order and, for each, writes a 32-byte record
into the completion ring at ``CPL_BASE + 32*(i mod 2^RING_SIZE)``, then increments
``RING_CONS``. A descriptor that cannot be read (bus error) still gets its record.

===== ======== ============= ====================================================
word  bits     field         meaning
===== ======== ============= ====================================================
0     [15:0]   tag           descriptor tag
0     [23:16]  status        0 OK, 1 completed with poisoned data, 2 aborted
0     [31:24]  err_class     first error of the command (0 none), see Errors
1     [31:0]   err_info      detail of the first error
2     [31:0]   err_addr_lo   address of the first error
3     [7:0]    err_addr_hi
3     [31:16]  desc_index    ring index ``i`` (low 16 bits)
4     [31:0]   poison_count  poisoned 64-bit lanes in the command's writes (see below)
5     [31:0]   cycles        core cycles from dispatch to the record write
6-7   [63:0]   nz_macs       non-zero weight slot issues times ``NUM_LANES``
===== ======== ============= ====================================================

The record is written only after every write the command issued has its response.
Records are written in ring order. ``poison_count`` adds, per write, the poisoned 64-bit
lanes it writes: a DMA command's scratchpad writes (load) or W beats (store), a compute
or pool command's post-processor write requests (a lane written by two requests counts
twice; band tasks of a band-streaming command are not counted).
