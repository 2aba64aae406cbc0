Test plan
=========

Every feature of the requirements is listed with the tests that check it and the cover
points that show it was exercised. Status: **now** = a test of that name is registered in
a test list (``dv/tests/tests.list``, ``dv/tests/err/tests.list``, ``dv/unit/*/tests.list``,
``dv/formal/tests.list``); **planned** = no test exists yet. The status says nothing about
whether a test passes: the results and the known failures are in the README. Expected
values come from the reference model (``dv/model``), from onnxruntime and ml-dtypes, or
from the C reference of the floating-point bench, never from the RTL. ``make test`` (CI)
runs every test list except the tests named in ``dv/regress.list``; ``make regress`` runs
those and that file's own test lines (more random seeds) before a release. Top-level names end in ``_v`` (Vision-inference) or ``_s`` (Sensor-hub);
``name_*`` below means both configurations, and unit-bench names end in ``_vis`` /
``_sen``.

Every top-level test runs from random initial state (``+verilator+rand+reset+2``) with
assertions on, the AXI monitor, a cycle watchdog and the full scoreboard (memory image
byte exact, records, ring order, write-before-record ordering, interrupts, ``RING_CONS``,
no transaction outstanding at the end). Unless the test sets its own bus (the race,
latency, watchdog, software-abort and performance tests do), the AXI profile is drawn
from the seed: latency 1..200 cycles (short, long random, fixed 200 cycles or wide),
reordering across IDs, optionally interleaved read beats, random ready backpressure on
AR/AW/W and valid gaps on R/B.

Cover points are those of ``ri_coverage`` (covergroups ``cg_layer``, ``cg_dma``,
``cg_feat``, ``cg_bclass``, ``cg_seg``, ``cg_band``, ``cg_wtype``: weight type INT8, BF16,
INT4-A8, INT4-A16 and the INT4 group size, per compute command; ``cg_gend``: INT4
group-end cases, a group end on a real tile, on a null tile, on the last K-slice of a
short last group, a fold with a row of the entry not present, and two group ends of one
entry two cycles apart, each crossed with W4A8 and W4A16; ``cg_fp8``: operand-format pair,
operand type and output format (INT8, BF16, E4M3, E5M2 saturating, E5M2 infinity) of every
command with FP8 operands or an FP8 output; ``cg_fp8_val``: the value class of each FP8
activation, weight and output (zero, subnormal, normal, largest finite, infinity, NaN per
format); ``cg_fp8_grp``: FP8 slot-group sizes of one to four quads and same-row
neighbours) and of the error coverage ``ri_err_cov``
(``cg_err``: class, source, policy, status and the cross of class and status, sampled
once per error a test checked; ``cg_race``: race and cycle offset, sampled once per race
trial whose alignment the probe confirmed). ``--`` means no cover point.

Features
--------

============================== ============================================== ======================== =======
feature                        tests (and what they check)                    cover points             status
============================== ============================================== ======================== =======
BBCSR weight format            ``model_vision``, ``model_sensor``: encoder    ``cp_tiles``,            now
                               against decoder; every layer test decodes its  ``cp_sparsity``,
                               image from the scratchpad in the model         ``cp_empty``,
                                                                              ``x_mode_sp``
INT8 slot grouping             ``model_*`` (groups against the rule,          ``cp_split``,            now
                               ``nz_macs`` of every record);                  ``cp_tiles``
                               ``bsch_random_*``, ``bsch_dense_*``,
                               ``bsch_single_*``, ``bsch_absent_*``,
                               ``bsch_sweep_*`` (all 2^16 patterns)
INT32 accumulation             ``xcheck_onnx`` (onnxruntime MatMulInteger /   ``cg_layer`` shape       now
                               ConvInteger on the model's accumulators);      points
                               ``acc_fwd_*``, ``acc_random_*``,
                               ``acc_random2_*``, ``acc_wrap_*``; output
                               bytes of every INT8 layer test
Requantization, ReLU, clip     ``model_*`` hand-computed cases;               ``cg_layer.cp_act``,     now
                               ``act_int8_*``; output bytes of every INT8     ``cg_feat.cp_act``
                               layer test
Matrix multiply                ``matmul_*``, ``matmul_rand50_v``,             ``cp_mode``              now
                               ``matmul_block_s``, ``bf16_matmul_*``
Convolution: kernel 1..7,      ``conv1x1_*``, ``conv3x3_s1_*``,               ``cp_kh``, ``cp_kw``,    now
stride 1/2, dilation, padding  ``conv3x3_s2_*``, ``conv3x3_dil2_*``,          ``cp_stride``,
                               ``conv_pad_*``, ``conv_rand_*``,               ``cp_dil``, ``cp_pad``,
                               ``conv7x7_*``, ``conv6x6_s2_*``,               ``x_k_stride``
                               ``bf16_conv3x3_s2_*``, ``bf16_conv7x7_*``
Depthwise                      ``dw3x3_*``, ``dw_block_v``, ``dw_rows_s``,    ``cp_mode``,             now
                               ``bf16_dw_*``; ``xcheck_onnx`` (grouped        ``x_mode_sp``
                               ConvInteger)
Dense and sparse INT8 weights  ``dense_int8_*``, ``sparse_rand50_v``,         ``cp_sparsity``,         now
                               ``sparse_block_v``, ``sparse_rows_v``,         ``x_mode_sp``
                               ``sparse_runs_v``, ``sparse_mix_s``
Multi-slice K, partial block   random shapes of every layer test (in_c past   ``cp_in_c``,             now
rows, partial pixel groups     one K-slice, out_c not a multiple of 4,        ``cp_out_c``,
                               pixels not a multiple of the lanes)            ``cp_pixels``
BF16 numerics: model           ``model_*``: binary32 and BF16 operations of   --                       now
                               ``ri_fp`` against hand-computed cases and
                               against the fp bench's C reference on random
                               operands; output-path cases
BF16 numerics: ml-dtypes       ``xcheck_onnx``: the BF16 layers of the model  --                       now
cross-check                    dumps recomputed with numpy float32 and
                               ml-dtypes bfloat16 (quad sums in tile-column
                               order, f2bf, BF16 output), exact compare
BF16 numerics: floating-point  ``fp_fadd``, ``fp_fmul``, ``fp_bmul``,         --                       now
cells                          ``fp_i2f``, ``fp_f2i``, ``fp_f2bf``
                               (``dv/unit/fp``: each cell at several
                               pipeline depths against ``ri_tb_fp_ref.c``,
                               operands biased to the special classes)
BF16 layers end to end         ``bf16_matmul_*``, ``bf16_conv3x3_s2_*``,      ``cg_feat.cp_dtype``,    now
                               ``bf16_conv7x7_*``, ``bf16_dw_*``,             ``cp_bf_pairs``,
                               ``bf16_rand50_*``, ``bf16_rows_*``,            ``cp_bf_adj``,
                               ``bf16_runs_*``; ``bf16_special_*``            ``cp_nan_out``,
                               (operands from the special classes);           ``cg_bclass.cp_bclass``
                               ``bf16_cancel_*`` (products that cancel
                               exactly inside each quad)
Output formats INT8 and BF16   ``int8_bf16out_*``, ``bf16_int8out_*``; the    ``cp_out_fmt``,          now
                               INT8 and BF16 layer tests                      ``x_dtype_out``
Activations and PWL table      ``act_int8_*``, ``act_bf16_*``: none, ReLU,    ``cg_feat.cp_act``,      now
                               clipped ReLU, sigmoid, tanh, GELU and a random ``cp_pwl``,
                               table (fails when a table used one segment     ``x_out_act``,
                               only); ``fused_int8_*`` (GELU),                ``cg_seg.cp_seg``,
                               ``fused_bf16_*`` (sigmoid)                     ``x_seg_out``
Residual add                   ``residual_int8_*``, ``residual_bf16_*``,      ``cp_res``,              now
                               ``fused_int8_*``, ``fused_bf16_*``             ``x_out_res``
Pooling                        ``pool_int8_*``, ``pool_bf16_*`` (BF16 with    ``cp_pool``,             now
                               special values): max 3x3 stride 2 padded, max  ``cp_pool_k``
                               2x2 stride 2, average 3x3 stride 2 padded,     (``other``: kernels 4 to
                               average 2x2 stride 1 padded, global average;   7), ``x_pool_dtype``
                               ``pool_k4to7_int8_*``, ``pool_k4to7_bf16_*``:
                               max 4x4 stride 2 padding 1, average 5x5 stride
                               1 padding 2, max 6x6 stride 2 padding 2,
                               average 7x7 stride 1 padding 3, max 7x7 stride
                               2 unpadded
Poison through the feature     ``poison_feat_*``: RPOISON in a BF16           ``cg_feat`` points       now
paths                          convolution input, a residual tensor, an
                               average-pool input and an activation-table
                               entry; WPOISON lanes and poison counts
                               against the model
3-D DMA, unaligned             ``dma_rand_*``: loads and stores, random       ``cg_dma``:              now
                               alignment both sides, row and plane gaps stay  ``x_dir_align``,
                               unwritten, ring wraps; ``dma_load_*``,         ``cp_row_bytes``,
                               ``dma_store_*``, ``dma_mixed_*`` (unit)        ``cp_rows``,
                                                                              ``cp_planes``
AXI rules and limits           monitor on every top-level test (INCR, 16      --                       now
                               beats, 4 KiB, W count, outstanding 32/16 and
                               4/2); ``dma_*`` unit checks; agent and
                               monitor: ``axi_agent_*``
Completion records, ring       scoreboard on every top-level test             --                       now
order, write responses before
record, done interrupt (W1C)
Descriptor checks, continue    ``desc_err_*``: unknown opcode, pool with      --                       now
after a rejected descriptor    ``ext_io``, DMA scratchpad overflow, each with
                               its exact ``err_info`` and address
APB reset and stopped core     ``apb_rst_rd_*``, ``apb_rst_wr_*``: an APB     --                       now
clock under a register access  reset cut into a read or a write at every
                               point of the access (probes count the three
                               places it is cut: request crossing, core
                               domain, response crossing); each later read
                               returns its own register, a cut write leaves
                               the old or the new value; ``apb_clk_stop_*``:
                               core clock stopped 150 to 600 APB cycles under
                               a read and a write, then core clocks 3 to 48
                               times slower than APB; ``make elab``
                               (``lint/reset_xdomain.tcl``): each domain's
                               reset reaches the other domain's registers
                               only through a synchronizer
Both resets, overlapping, at   ``apb_rst_both_*``: core and APB resets at     --                       now
random moments                 random moments under register traffic,
                               overlapping by zero to tens of cycles,
                               released in either order, five core clock
                               periods (2.5 to 50.4 ns) against 10.07 ns
                               APB; every transfer completes, values follow
                               the reset rules; fails unless both resets
                               were first seen low in each link state and
                               in LEAVE before its echo
Register block from X          ``make elab`` (``lint/ras_xreset.tcl``,        --                       now
                               ``dv/gls/ri_ras_xreset_tb.sv``): the block's
                               gate netlist in Icarus from X, both
                               configurations, 400 / 300 MHz staggered and
                               400 / 100 MHz together; every control output
                               known, 36 register accesses checked
Reset under traffic            ``reset_traffic_*``: reset mid command,        --                       now
                               PSLVERR during core reset, clean layer after;
                               ``acc_reset_*``, ``bsch_reset_*`` (unit)
SLVERR / DECERR on reads       ``rd_err_*`` (default policy);                 ``cg_err``: ``cp_cls``   now
                               ``err_rd_bus_*``: poison and continue, abort   (rd_bus),
                               under ``ERR_POLICY.RD_BUS``, descriptor-fetch  ``cp_policy``,
                               errors reject the descriptor                   ``x_cls_status``
RPOISON, DMA path              ``rd_err_*``: RPOISON lanes, unaligned         ``cg_err`` (rpoison)     now
                               destination, stores carry WPOISON
RPOISON through the array      ``err_rpoison_*``: activation, weight-value    ``cg_err`` (rpoison)     now
                               and parameter lanes poisoned; output lanes
                               and poison count against the model
Weight poison per value        ``wpois_*``: a stored tile with values in a    --                       now
                               clean and a poisoned 64-bit sub-word (INT8,
                               BF16, INT4 W4A8 and W4A16, a boundary inside a
                               tile row, several sub-words, random
                               placements); only the poisoned values'
                               products are poisoned, output lanes and poison
                               count against the model, placements chosen
                               where poison per tile would differ;
                               ``wsd_wpois_*``, ``bsch_wpois_*`` (unit)
Write SLVERR / DECERR          ``err_wr_bus_*``: store B SLVERR and DECERR    ``cg_err`` (wr_bus)      now
                               abort; a record B SLVERR is logged only
Format checks POPCOUNT,        ``err_fmt_popcount_*``,                        ``cg_err`` (format)      now
COL_RANGE, PTR_ORDER,          ``err_fmt_colrange_*``,
PTR_BOUND                      ``err_fmt_ptrorder_*``,
                               ``err_fmt_ptrbound_*``: one corrupt field per
                               image, record ABORTED, FORMAT, ``err_info``
                               and ``err_addr`` as the decoder chapter
                               defines; a clean layer after
Format checks ZERO_COUNT,      no test                                        --                       planned
COL_ORDER, VAL_BYTES, POISON
Response watchdog (TIMEOUT)    ``err_wdog_rd_*`` (load aborts),               ``cg_err`` (timeout,     now
                               ``err_wdog_fetch_*``, ``err_wdog_cpl_*``       source axi)
                               (logged only, no abort)
Hung bus (HUNG, fatal)         ``err_wdog_hung_*``,                           ``cg_err`` (hung)        now
                               ``err_wdog_hung_fetch_*``: STATUS.FATAL,
                               o_irq_fatal, no further record
Stop on error and resume       ``err_stop_*``: rejected descriptor and store  --                       now
                               B error stop the queue, prefetch continues,
                               RESUME, no stop when STOP_ON_ERR is clear
Software abort                 ``err_sw_abort_*``: during compute, during     ``cg_err`` (sw_abort)    now
                               DMA, ignored while idle
ERR_POLICY, one data-error     ``pol_rpoison_*``: RPOISON bit alone: a load   ``cg_err``:              now
class alone                    beat with RPOISON aborts (ABORTED, RPOISON,    ``cp_policy`` (rpoison,
                               beat address, load ID), a load with SLVERR     spm_ue, acc_ue),
                               completes POISONED, RD_BUS; ``pol_spm_ue_*``:  ``x_cls_status`` (acc_ue
                               SPM_UE bit alone: a DMA store and a 1x1        x aborted)
                               convolution reading a planted uncorrectable
                               word abort (SPM_UE at the word);
                               ``pol_acc_ue_*``: ACC_UE bit alone: an
                               uncorrectable accumulator word found by the
                               drain aborts (ACC_UE, word 0), the layer again
                               exact; first-error capture of each; a clean
                               command after
SECDED, corrected counters,    ``err_secded_*``: scratchpad single and double ``cg_err`` (spm_ue,      now
o_irq_ce threshold             bit, CE_THRESH 1 and 2, accumulator single and acc_ue, source scrub,
                               double bit; ``scrub_ue_*``, ``scrub_ue_pol_*`` policy spm_ue)
                               (the scrubber's capture sampled with its
                               source and policy); unit: ``spm_inject_*``,
                               ``spm_ce_every_*``, ``spm_scrub_*``,
                               ``acc_inject_*``, ``acc_inj_every_*``,
                               ``cmn_secded``
Internal FIFO parity injection ``err_fifo_ctrl_*``, ``err_fifo_data_*``,      ``cg_err`` (fifo_ctrl,   now
                               ``err_fifo_ctrl_btrk_*``,                      fifo_data)
                               ``err_fifo_ctrl_word_*``,
                               ``err_fifo_data_word_*``: a single shot on
                               every storage ID 0..30 of the errors chapter,
                               each field value, runs split by ``+IDS`` so
                               every fatal ID ends its own run; each shot
                               followed by a resident INT8 convolution with
                               residual and activation table (so IDs 17 and
                               19 are written), a store and a load; the
                               expected record, first-error capture and
                               IRQ_STATUS (CMD_ERR, FATAL) of each ID from
                               the model's ``ri_fifo_par::outcome`` (the
                               chapter's rows: field really flipped, class,
                               source, detail, writing command, abort,
                               rejected descriptor or fatal stop);
                               ERR_POLICY.FIFO_DATA set. ID 15 is written
                               only with an uncorrectable accumulator report,
                               which these commands do not make: the shot
                               must stay armed. ``err_fifo_*_int4_*``: ID 30
                               (scheduler scale-record buffer, data only)
                               with the compute's weights INT4 (``+WT``):
                               data run on both configurations, the control
                               field bit and ERR_POLICY.FIFO_DATA clear
                               (POISONED completion) at Sensor-hub
CTRL_PAR (fetch buffer, B      ``err_fifo_ctrl_*`` (last ID 23: the next      --                       now
tracker, W-order FIFO; fatal)  descriptor fetch), ``err_fifo_ctrl_btrk_*``
                               and ``err_fifo_data_*`` (ID 27: the store's
                               B), ``err_fifo_ctrl_word_*`` and
                               ``err_fifo_data_word_*`` (ID 28: the compute's
                               record write, no W beat leaves, the burst
                               stays outstanding): STATUS.FATAL,
                               IRQ_STATUS.FATAL, o_irq_fatal, RING_CONS
                               stopped, no later record
Injection register refusal     ``err_inj_arm_*``: arming INJ_FIFO with ID 31  --                       now
                               (``FIFO_IDS``; both field bits, with and
                               without EVERY) and writing INJ_MASK_LO/HI/X
                               while armed are refused with PSLVERR and
                               change nothing (read back); IDs 0 and 30 arm;
                               disarm reopens the masks; another target with
                               ID field 31 arms; a load and a store
                               afterwards as the model predicts, error log
                               empty
Descriptor queue parity        ``fv_cp_dq_*``: detection in the queue alone   ``cg_err`` (dq_parity,   now
(queue)                        (proof harness run in simulation)              never sampled yet)
Descriptor queue parity at the ``err_fatal_dq_s``: DQ_PARITY (fatal) while    --                       now
top level                      a long DMA load runs; no burst and no record
                               afterwards
Partial write over an          ``err_rmw_ue_long_s``: a load's first write    ``cg_err``: ``cp_cls``   now
uncorrectable sub-word         is partial over a word with a double-bit
                               error: POISONED, SPM_UE; ``err_rmw_ue_s``:
                               the same write as the load's only write
                               (fails: README known issues)
DMA descriptor boundaries      ``err_desc_s``: 3-D load and store ending at   --                       now
                               the scratchpad's end run, one row more is
                               rejected; ``err_info`` of each DMA check
FIFO ID 17 during a residual   ``err_fifo_res_s``: single shot into the       ``cg_err`` (fifo_data)   now
layer                          post-processor's residual word buffers while a
                               residual layer runs: POISONED, FIFO_DATA
                               (VPP), exact values, some output lane with
                               WPOISON
BF16 special values through    ``bf16_special_pwl_s``: NaN, infinities and    ``cg_bclass``            now
the table                      subnormals into the sigmoid table
Next command within 64 cycles  ``err_latency_*``: load aborted by policy,     --                       now
after a failed command         store aborted by a B error; first AR of the
                               next command at most 64 cycles after the last
                               response, asserted. ``err_latency_ext_*``: the
                               same failures followed by a band-streaming
                               command; its first band load's AR at most 64
                               cycles after the last response, asserted; its
                               record and outputs against the model
Performance, INT8 1x1 conv     ``perf_conv1x1_v``: fails below 90 % of 512    --                       now
dense and 50 % sparse          MACs per cycle, or when the sparse layer takes
                               more than 60 % of the dense cycles
Performance, BF16 matrix       ``perf_bf16_v``: 128 x 128 x 128, fails below  --                       now
multiply                       85 % of 128 MACs per cycle
Performance, BF16 matrix       ``perf_bf16_res_v``: the 128 x 128 x 128 BF16  --                       now
multiply with residual         layer of ``perf_bf16_v`` with a BF16 residual
                               tensor, doorbell to record, fails below 85 %
                               of 128 MACs per cycle; output against the
                               model
Performance, pooling           ``perf_pool_max_v`` (3 x 3 stride 2, padding   --                       now
                               1) and ``perf_pool_gap_v`` (global average) of
                               a 64-channel 32 x 32 INT8 map: input elements
                               consumed (window positions inside the input
                               per output element; global average: every
                               element once) over the pool command's cycles
                               from dispatch (busy probe) to its record's
                               address phase; fails below 80 % of 16 elements
                               per cycle; output against the model
BF16 element alignment checks  ``desc_bf16_*``: codes 0x60..0x69, each field  --                       now
                               alone odd on a resident BF16 layer, a BF16 max
                               pool and a band-streaming BF16 layer, and
                               check-order cases (several odd fields; odd
                               ext_out with band_rows 0; INT8 operands with
                               BF16 output); record (ABORTED, DESC, err_info
                               word and code, err_addr) from the model; an
                               INT8 layer with odd pitches runs
Command overlap (wait_prev)    ``perf_overlap_v``: two independent resident   --                       now
                               1x1 INT8 commands, then INT8 followed by BF16,
                               ``wait_prev = 0``: MAC idle at most 64 cycles
                               between the first's last slot group and the
                               second's first (probe, split by the model's
                               slot-group counts), and the second's first
                               group before the first's record hand-over
                               (race confirmed); ``overlap_dep_*``: the
                               second reads the first's output with
                               ``wait_prev = 1`` (INT8, and BF16 output into
                               BF16 operands): no slot group of it before the
                               first's record hand-over, outputs against the
                               model, and the model flags the same pair with
                               ``wait_prev = 0``; ``overlap_rand_*``: a
                               random mix of independent (0) and dependent
                               (1) INT8 and BF16 commands against the model
Command overlap: aborts with   ``ovl_err_a_*``, ``ovl_err_b_*``,              ``cg_err`` (fifo_ctrl,   now
two commands in flight         ``ovl_err_ab_*``, ``ovl_sw_abort_*``: A, a     spm_ue, sw_abort)
                               resident 1x1 INT8 convolution whose
                               post-processor drain per pixel group is
                               several times its compute, then B (``wait_prev
                               = 0``); a probe thread samples the front tag,
                               record hand-overs, reports, flush and
                               software-abort pulses in one place and each
                               part fails unless its events came with B front
                               and A's record pending. ``ovl_err_a_*``: a
                               drain-buffer control parity shot (ID 20) armed
                               once B is front: A ABORTED, FIFO_CTRL; B runs
                               again (after A's record the MAC array issues
                               exactly the model's slot-group count of B),
                               its record and outputs against the model.
                               ``ovl_err_b_*``: ERR_POLICY.SPM_UE alone, B's
                               first input word uncorrectable: no flush
                               before A's record, A's record and outputs
                               against the model, then B ABORTED, SPM_UE at
                               the word. ``ovl_err_ab_*``: both, the shot
                               armed after B's report: A ABORTED, FIFO_CTRL,
                               then B ABORTED, SPM_UE, B not run again (no
                               MAC issue after A's record).
                               ``ovl_sw_abort_*``: CTRL.SW_ABORT once B is
                               front: both ABORTED, SW_ABORT, in ring order.
                               One flush in each part
Command overlap: aborts,       ``overlap_sw_abort_*``: software abort with    ``cg_err``               now
second stimulus                both commands in flight (both ABORTED,
                               SW_ABORT, ring order);
                               ``overlap_defer_abort_*``: the later command's
                               FORMAT abort waits until the earlier command's
                               record is handed over; each checks from the
                               probe that both commands were in flight at the
                               event
Scratchpad error reports never ``spmerr_burst_*``: uncorrectable words under  ``cg_err`` (spm_ue)      now
dropped, with requester        read-modify-write and scrubber traffic, every
                               report in the log once with its requester in
                               info[19:16], record POISONED per the model,
                               the probe's count of a full bank queue
                               asserted non-zero; ``spmerr_ovl_*``: an SPM_UE
                               on a post-processor read during command
                               overlap charged to the earlier command;
                               ``spm_errstorm_*`` (unit): every report
                               predicted and checked
Random regression              ``rand_v``, ``rand_s``: about 30 steps in an   ``cg_layer``,            now
                               order drawn from the seed, each a batch of     ``cg_feat``, ``cg_dma``,
                               descriptors behind one doorbell: resident      ``cg_err``
                               compute layers (matrix multiply, 1x1, 3x3,
                               strided, dilated, padded, depthwise), pool
                               commands, random 3-D DMA batches,
                               band-streaming layers (RPOISON on the external
                               input in one of three), descriptor and
                               descriptor-fetch errors, read errors on loads,
                               a weight count error, a parity injection, a
                               fatal parity error recovered by reset, reset
                               under traffic, write bus errors (a store B
                               SLVERR or DECERR aborts, a record B error is
                               logged), ERR_POLICY aborts (RD_BUS, RPOISON,
                               SPM_UE and ACC_UE each abort with its bit set,
                               an error of a clear class poisons), software
                               abort (during compute, during DMA, idle),
                               response watchdogs (a withheld load burst,
                               store B, descriptor fetch and record B:
                               TIMEOUT aborts or is logged), HUNG on a
                               withheld load and fetch recovered by reset,
                               SECDED injection (one and two flipped bits in
                               a scratchpad word and an accumulator word);
                               data type, output format, activation, residual
                               and sparsity pattern each take the value used
                               least so far, and so does each error step's
                               variant; memory, records, ring order,
                               first-error capture, IRQ_STATUS, CE_SPM,
                               CE_ACC and the interrupt lines against the
                               model; every kind and variant it names counted
                               from the records, registers and probes and
                               asserted non-zero; six more seeds in
                               ``make regress`` (``rand_v_503`` to
                               ``rand_s_508``), others with
                               ``+SEED=<n> +STEPS=<n>``
Weight image rewritten in      ``wt_reload_*``: per round (1x1 and 3x3        --                       now
place between commands         INT8 layers, one decoder pass) command 1 with
(wsd_job_t.cmd_first)          image A, a DMA load of image B at the same
                               ``wt_base`` with the same ``wt_tiles`` and
                               ``wt_val_bytes`` but tiles moved between block
                               rows (pointers asserted different) and other
                               columns, patterns and values, then command 2
                               (``wait_prev = 1`` asserted in its descriptor)
                               on the same shape: both outputs and records
                               against the model
16-beat read throughput        ``perf_dma_v``: fixed 200-cycle latency,       --                       now
against 200 cycles             fails below 85 % R busy, alone and with the
                               scrubber; ``dma_perf_*`` (unit) prints the
                               figure only
Scheduler latency and rate,    ``bsch_perf_*``, ``bsch_winfull_*``            --                       now
window barrier
Scratchpad arbitration and     ``spm_random_*``, ``spm_starve_*``,            --                       now
starvation bound               ``spm_prio_*``; ``fv_spm_arb``
Outstanding-transaction        ``fv_dma_rd_*``, ``fv_dma_wr_*``               --                       now
counters
Flush of the compute units     ``acc_flush_*``, ``bsch_flush_*``; every abort --                       now
                               test at the top level
Common cells                   ``cmn_*``: FIFO, handshake CDC, synchronizers, --                       now
                               reset synchronizer, register slice, SECDED,
                               arbiter, popcount, leading-zero count, RAMs,
                               clock gate
Band streaming: descriptor     ``ext_desc_*``: one descriptor per             --                       now
checks (``ext_io``)            band-streaming check of the formats chapter,
                               each the first to fail (band_rows 0, output
                               pixels not dense, rows above 65535 bytes,
                               buffer pair of size 0 or past the scratchpad,
                               buffer below a band, buffers overlapping each
                               other, the weight image, the parameters or the
                               residual), a pool command with ``ext_io``, a
                               resident command with a band field; each
                               ABORTED with DESC, ``err_info`` {word, code}
                               and ``err_addr`` against the model; the valid
                               command before and after; ``desc_err_*``
                               (``ext_io`` with band_rows 0)
Band streaming: bands, halo    ``ext_conv1x1_*``, ``ext_conv3x3_s1_*``,       ``cg_band``:             now
rows, buffers, external input  ``ext_conv3x3_s2_*``, ``ext_conv7x7_*``        ``cp_bands``,
and output                     (padding 3), ``ext_dw3x3_*``,                  ``cp_halo``;
                               ``ext_matmul_*``, ``ext_bf16_*``,              ``cg_layer``,
                               ``ext_residual_*``, each over several bands,   ``cg_feat``
                               and ``ext_rand_*`` (three layers of random
                               mode, operand type, output format, residual,
                               activation and band kind: one row, short last
                               band, one band, any); 200-cycle memory,
                               reordering across IDs, backpressure; output
                               rows in external memory at any alignment
                               (bytes between rows never written), the
                               buffers' final content (DMA stores after the
                               command) and the records against the model;
                               each layer's model result checked against a
                               resident run of it; ``ext_model_*``: 40 random
                               layers through the model alone, same check
Band streaming: poison through ``ext_poison_*``: RPOISON on one lane of the   ``cg_feat`` points       now
band loads                     external input tensor (band_rows 1, so its
                               halo rows are loaded by several bands);
                               WPOISON lanes of the output rows, poison
                               count, status POISONED and class RPOISON
                               against the model
Band streaming: overlap,       ``perf_ext_v``: the 1x1 performance layer with ``cg_band``:             now
barrier waits, throughput      input and output external at 200 cycles of     ``cp_wait_load``,
                               latency, band_rows 2; prints MAC utilization   ``cp_wait_in``,
                               and PERF_BAR_LOAD/IN/OUT/STORE (no target in   ``cp_wait_out``,
                               the requirements); fails unless band loads and ``cp_wait_store`` (their
                               band stores took place in cycles in which the  ``no`` bins for IN and
                               MAC array issued; every ``ext_*`` test prints  STORE cannot be hit: see
                               and samples the four counters' advances        below)
16-beat reads beside compute   ``ext_dma_v``: the same layer in two bands of  --                       now
traffic                        eight rows; band 1's load (64 bursts of 16
                               beats) runs while band 0 computes; R busy of
                               its beats asserted at least 85%, and the MAC
                               array must issue in that window
Band streaming: error paths    ``ext_err_rd_*`` (SLVERR and RPOISON on band   ``cg_err``: ``cp_cls``   now
                               n+1's load while band n computes, confirmed
                               from the bus and the MAC probe; default policy
                               POISONED against the model, abort policy
                               drained and clean after), ``ext_err_wr_*``
                               (SLVERR, DECERR on band stores),
                               ``ext_err_abort_*`` (software abort with a
                               load, a store and compute in flight),
                               ``ext_err_reset_*`` (core reset under
                               streaming), ``ext_err_wdog_*`` (withheld band
                               load, TIMEOUT), ``ext_err_desc_*`` (every
                               band-streaming check code, exact ``err_info``,
                               and a just-fitting layout accepted); every
                               abort test checks that the record follows the
                               last outstanding response; ``ext_err_rd_*``
                               and ``ext_err_wr_*`` check the failing band's
                               index from the band-sequencer probe
INT4 weights: matrix multiply  ``int4_matmul_a8_*``, ``int4_matmul_a16_*``,   ``cg_wtype``:            now
and convolutions, every G      ``int4_conv1x1_a8_*``, ``int4_conv1x1_a16_*``, ``cp_wtype``,
                               ``int4_conv3x3_a8_*``, ``int4_conv3x3_a16_*``: ``cp_gsize``,
                               one layer per group size (32, 64, 128, 256), K ``cp_gsize_a8``,
                               over two or three groups (some with a short    ``cp_gsize_a16``;
                               last group), dense or 50 % sparse, random      ``cg_gend``
                               output format, activation and residual;
                               outputs and records against the model; the
                               accumulator's group stream (probe) has exactly
                               one group end per pixel group, block row and
                               weight group, null tiles where the block row
                               has no tile in the group-end K-slice, and no
                               group of an entry in the cycle after its group
                               end
INT4 odd counts, padding       ``int4_odd_*``: every stored tile an odd count ``cg_gend``              now
nibble, stored zero nibbles    (zero padding nibbles, asserted), then junk in
                               every padding nibble (ignored), then a stored
                               zero nibble in the padding position of odd
                               tiles (count made even, VAL_BYTES unchanged);
                               against the model
INT4 sparsity and absent tiles ``int4_sparse_*``: random 50 % zeros (about    ``cg_gend``:             now
                               half stored, asserted), 2x2 blocks, runs and   ``null_tile``,
                               an empty block row (absent tiles asserted),    ``fold_absent``
                               single non-zeros (count 1); null tiles counted
                               as above
INT4 depthwise, group-end      ``int4_dw_*``: 3x3 depthwise, G below and      ``cg_gend``              now
union of block rows            above Cp, W4A8 and W4A16; each layer has a
                               block row with a tile in a group but none in
                               its group-end K-slice (asserted), and at least
                               one group end per pixel group and (block row,
                               group) with a tile
INT4 scales: negative,         ``int4_scale_*``: one layer per kind, the kind --                       now
subnormal, zero                asserted present in a record that is folded;
                               against the model
INT4 poisoned scale records    ``int4_poison_*``: RPOISON on the external     --                       now
                               copy of the scale table: a record of a block
                               row with elements in its group (POISONED, some
                               but not all outputs poisoned, as the model
                               says), a record of a block row without
                               elements in its group (nothing poisoned,
                               record OK)
INT4 group ends of one entry   ``int4_b2b_v``: one block row, one element per ``cg_gend``:             now
two cycles apart               group, one K-slice per group, one pixel, W4A8  ``back_to_back``
                               and W4A16: fails unless two group ends of the
                               entry came exactly two cycles apart (never
                               one); Sensor-hub cannot produce it (two
                               K-slices per group or more)
INT4 format checks             ``int4_fmt_popcount_*`` (odd count raised by   ``cg_err`` (format)      now
                               one, pattern unchanged),
                               ``int4_fmt_valbytes_*`` (even count raised by
                               one with a pattern bit: the row's
                               ceil(count/2) byte sum grows): ABORTED,
                               FORMAT, ``err_info`` and ``err_addr`` as the
                               decoder chapter defines, the model's
                               prediction checked against it; a clean INT4
                               layer after
INT4 column range at a group   ``int4_fmt_colrange_gend_*``: a column index   ``cg_err`` (format)      now
end                            at or above KC on a tile that is not the first
                               of its block row, read as the column ending a
                               group-end segment (group 0's, a later group's,
                               the last block row);
                               ``int4_fmt_colrange_gfirst_*``,
                               ``int4_fmt_colrange_nogend_*``: the
                               neighbouring cases; ABORTED, FORMAT, COL_RANGE
                               against the model, a clean INT4 layer after
INT4 descriptor checks         ``int4_desc_*``: codes 0x70..0x73 and 0x5C     --                       now
                               each first to fail, check order (0x70 before
                               0x71 before 0x72 before 0x73, BF16 alignment
                               before 0x70, 0x70 before band checks, 0x5B
                               before 0x5C), reserved wt_gsel, scale_base,
                               scale_pitch without wt_int4 and wt_int4 on a
                               pool (DCHK_RSVD, word); ABORTED, DESC, code
                               from the chapter, err_info and err_addr from
                               the model; the valid layer again with its
                               table ending at the scratchpad's end
INT4 band streaming            ``int4_ext_*``: two band-streaming INT4 layers ``cg_band``,             now
                               of two bands or more, W4A8 and W4A16, scale    ``cg_wtype``
                               table resident beside the buffers; external
                               output rows, buffers and records against the
                               model, each layer's result against a resident
                               run in a second model
INT4 command overlap           ``int4_ovl_*``: INT8, W4A8, BF16, W4A16, INT8  ``cg_wtype``             now
                               behind one doorbell with ``wait_prev = 0``:
                               the group stream shows the five commands in
                               order, and each later command's first group
                               reaches the accumulator before the earlier
                               record's hand-over (overlap confirmed);
                               outputs against the model
Performance, INT4 weights      ``perf_int4_a8_v``: the dense 1x1 performance  --                       now
                               layer with INT4 weights, G = 64: fails below
                               90 % of 512 MACs per cycle;
                               ``perf_int4_a16_v``: dense 128 x 128 x 128
                               matrix multiply, G = 128, BF16 activations:
                               fails below 85 % of 128 MACs per cycle; each
                               prints the decoder's weight bytes read (read
                               grants of its three ports) beside the INT8 or
                               BF16 version of the layer
FP8 descriptor fields and      ``model_*``: every value of word 0 [15:10] on  --                       now
checks                         a compute command (a format bit without its
                               enabling field: DCHK_RSVD word 0), 0x78..0x7A
                               alone and in check order (a reserved bit
                               first, 0x78 before 0x79 before 0x7A, 0x78
                               before the shape checks, 0x7A before the BF16
                               alignment), no BF16 alignment on FP8 tensors,
                               FP8 outputs of INT8, BF16 and INT4 layers
                               accepted, the six bits in DMA and pool
                               commands (0x02); ``fp8_desc_*``: the same
                               codes at the top level, ABORTED, DESC,
                               ``err_info`` and ``err_addr`` from the model,
                               the valid FP8 layer before and after
FP8 numerics: model            ``fp8_model`` with ``xcheck_fp8`` (decode,     --                       now
                               products, conversion against ml-dtypes);
                               ``model_*``: a hand-computed layer whose quad
                               sum (1 + 2^25) + (-2^25 + 1) is +0 only in the
                               specified order, FP8 output cases (ties,
                               saturation, infinity, NaN, residual, ReLU,
                               clipped ReLU with a subnormal bound, PWL, NaN
                               without a look-up), the FP8 grouping rule
                               against its definition
FP8 numerics: ml-dtypes        ``xcheck_fp8_layers``: the FP8 layers of the   --                       now
cross-check of layers          ``model_*`` dumps (every format pair, both
                               configurations) recomputed with ml-dtypes
                               float8_e4m3fn / float8_e5m2 and numpy float32
                               in stream order, the quad sums (p0 + p1) + (p2
                               + p3), and the output f2f8(fmul(fadd(acc,
                               bias), scale)) in E4M3, E5M2 saturating and
                               E5M2 infinity; fails unless NaN and infinite
                               sums and saturated, infinite, subnormal and
                               zero outputs occur
FP8 layers end to end          ``fp8_matmul_*``, ``fp8_conv3x3_s2_*`` (3x3    ``cg_fp8``: ``cp_pair``, now
                               stride 2, dilation 2, padding 2),              ``cp_out``,
                               ``fp8_conv7x7_*``, ``fp8_dw_*``: one layer per ``x_pair_out``;
                               operand-format pair (E4M3 / E5M2 activations   ``cg_fp8_grp``
                               and weights), FP8 outputs in turn; outputs and
                               records against the model
FP8 sparsity and absent tiles  ``fp8_rand50_*``, ``fp8_runs_*``,              ``cg_layer.cp_sparsity`` now
                               ``fp8_rows_*``: random 50 % zeros, runs of
                               absent tiles, empty block rows, every pair
FP8 special values             ``fp8_special_*``: 8 % special operands        ``cg_fp8_val``:          now
                               (subnormals, zeros, the largest values, E4M3   ``cp_act_cls``,
                               NaN, E5M2 infinity and NaN, cancelling pairs), ``cp_wt_cls``,
                               fails without a NaN output;                    ``cp_out_cls``
                               ``fp8_subnormal_*``: subnormal operands and
                               small outputs (fails without a subnormal
                               operand); ``fp8_ovf_e4m3_*``,
                               ``fp8_ovf_e5m2s_*``, ``fp8_ovf_e5m2i_*``:
                               output scales that overflow each mode (fails
                               without a saturated or infinite output);
                               ``fp8_cancel_*``: dense convolutions whose
                               product pairs cancel (fails without a zero
                               accumulator)
FP8 output of every operand    ``fp8_from_int8_*``, ``fp8_from_bf16_*``,      ``cg_fp8``: ``cp_ops``,  now
type, activations, residual    ``fp8_from_int4_*``: FP8 outputs (E4M3, E5M2   ``x_ops_out``,
                               saturating, E5M2 infinity) of INT8, BF16 and   ``cp_act``, ``cp_res``
                               INT4-weight layers; ``fp8_int8out_*``,
                               ``fp8_bf16out_*``: INT8 and BF16 outputs of
                               FP8 layers; ``fp8_act_*`` (ReLU, clipped ReLU,
                               PWL tables), ``fp8_residual_*`` (FP8 residual
                               of the output format); against the model
FP8 band streaming             ``fp8_ext_*``: five band-streaming FP8 layers  ``cg_band``, ``cg_fp8``  now
                               of two bands or more, every pair and output
                               format; external rows, buffers and records
                               against the model, each against a resident run
                               in a second model
FP8 slot grouping and FP32     ``bsch_fp8_*``, ``bsch_fp8_rows_*``,           --                       now
spacing (unit)                 ``bsch_fp8_dense_*``, ``bsch_fp8_flush_*``:
                               groups of one to four quads on indices 8q +
                               2c, Sensor-hub halves (bpos, qlast), fp8 and
                               the formats on every group, segments of a job
                               interleaved, FP32 spacing at every issue
FP8 quad sums (unit)           ``acc_fp8_*``, ``acc_fp8_dist_*``,             --                       now
                               ``acc_fp8_flush_*``: groups of one to four FP8
                               quads (Sensor-hub halves), products from the
                               FP8 cell bench's C reference, quad sums and
                               accumulation with the C binary32 reference,
                               drains against the accumulator model, rows at
                               every distance from 2
FP8 output path (unit)         ``vpp_out_fp8_*``, ``vpp_out_fp8i_*``: the     --                       now
                               post-processor through its ports (layer, jobs,
                               bank hand-over, drain, read and write ports
                               with random ready) writing E4M3, E5M2
                               saturating and E5M2 infinity outputs of
                               binary32 and INT32 accumulators with ReLU,
                               clipped ReLU, PWL tables and FP8 residuals,
                               every byte against the model's output path,
                               gaps unwritten; ``vpp_out_int8_*``,
                               ``vpp_out_int8f_vis``, ``vpp_out_bf16_*``: the
                               same bench on INT8 and BF16 outputs
Performance, FP8               ``perf_fp8_v``: dense E4M3 matrix multiply of  --                       now
                               128 pixels, 256 input and 128 output channels,
                               operands in the scratchpad; fails below 85 %
                               of 256 MACs per cycle
============================== ============================================== ======================== =======

Two ``cg_band`` bins cannot be hit by a block that meets the compute dataflow chapter
(Band streaming, Barrier waits): ``cp_wait_in.no`` and ``cp_wait_store.no``. At the start
of every band-streaming command both buffers are empty, so the compute stage waits on
input buffer 0 while band 0's load runs (at least the load stage's three set-up cycles
even when the band loads nothing, with the loop nest ready for a band from the cycle
after the start) and the store stage waits on output buffer 0 while band 0 computes; so
``PERF_BAR_IN`` and ``PERF_BAR_STORE`` advance in every such command. Their exclusion
belongs in ``lint/coverage_waivers.vlt`` (``coverage_bin_off``, with that reason).

``cg_fp8_grp.cp_quads`` bins ``q2``, ``q3`` and ``q4`` are Vision-inference only: a
Sensor-hub FP8 slot group is one quad (dataflow chapter, Slot grouping (FP8)), so a
Sensor-hub run never samples them.

``cg_gend`` is sampled by the INT4 tests from what the accumulator's group stream showed
(a group end with valid slots, one without, two group ends of one entry two cycles apart)
and from the layer and its stored image read back (a short last group; a fold with a row
that has no partial). ``back_to_back`` needs two consecutive weight jobs that both end a
group, that is one K-slice per group: only Vision-inference has it (G = 32, or G = 64 with
INT8 activations). At Sensor-hub every group has two K-slices or more, and the weight job
between two group ends of an entry issues a group of that entry (a marker group when it
has no tile) or the other entries' groups first, so two group ends of one entry are at
least three cycles apart and a Sensor-hub run never samples the bin.

Races named by the requirements
-------------------------------

Each race test checks, from the probe monitor or the agent's fault log, that the race it
names actually happened, and fails otherwise.

================================ =========================================== ==================== =======
race                             test and how the race is confirmed          cover points         status
================================ =========================================== ==================== =======
Uncorrectable word in the cycle  ``err_race_ue_*``: a store reads a word     ``cg_race``:         now
a command aborts for another     with a planted double-bit error while its   ue_abort,
reason                           first B answers SLVERR; the word is moved   ``cp_offset``
                                 until the SPM_UE and WR_BUS reports are on
                                 the error outputs in the same cycle (fails
                                 if never); one flush, record by precedence,
                                 later read poisoned without a new report
Bus error on the last beat of a  ``err_race_last_*``: SLVERR on the last     ``cg_race``:         now
burst whose earlier beats        beat of a 16-beat load, that beat withheld  last_beat
already reached the array        60 cycles; fails unless DMA writes of
                                 earlier beats reached the scratchpad before
                                 it (operands are scratchpad-resident);
                                 policy clear and set
Count mismatch found after part  ``err_race_count_*``,                       ``cg_race``:         now
of its block row was scheduled   ``err_race_count_ks_*`` (two K-slices):     count_part
                                 POPCOUNT in tile position P of block row 0;
                                 fails when no tile reached the scheduler
                                 between dispatch and the FORMAT report
Back-to-back FP32 updates to one ``bf16_race_v``, ``bf16_race_s``: BF16      ``cg_race``:         now
accumulator across a run of      layers with one-row tiles in runs of absent fp32_raw,
absent tiles                     tiles; fails when no two quad sums of one   ``cp_offset``;
                                 accumulator arrived exactly two cycles      ``cp_bf_adj`` of
                                 apart, and when two arrived in consecutive  ``cg_feat``
                                 cycles; ``bf16_race_cov_*``: the same test
                                 (a subclass) with other seeds, each run the
                                 probe confirmed sampled into ``cg_race``
Back-to-back FP32 updates to one ``fp8_race_v``, ``fp8_race_s``: FP8 matrix  ``cp_adj`` of        now
accumulator across a run of      multiplies whose block rows keep one row    ``cg_fp8_grp``
absent tiles, FP8 groups         with one non-zero per tile in runs of
                                 absent tiles (asserted present in the
                                 stimulus); fails when no two FP8 quad sums
                                 of one accumulator arrived exactly two
                                 cycles apart, and when two arrived in
                                 consecutive cycles
Scrubber correcting a word that  ``err_race_scrub_*``: single-bit errors in  ``cg_race``:         now
DMA writes in the same cycle     a region ahead of the scrubber, a DMA load  scrub_dma,
                                 catches up with it; fails unless a DMA      ``cp_offset``
                                 write came 1..3 cycles after the
                                 scrubber's read grant of that word; the DMA
                                 data stays, CE_SPM counts
Band n+1's load failing while    ``ext_err_rd_*``: SLVERR and RPOISON a      ``cg_race``:         now
band n computes (band streaming) quarter into band 2's input; fails unless   band_load,
                                 band 1's load was answered, band 0's store  ``cp_offset``
                                 had started and the MAC array issued within
                                 4 cycles of the error beat; the failing
                                 band's index (2) from the band-sequencer
                                 probe
================================ =========================================== ==================== =======
