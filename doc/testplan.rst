Test plan
=========

Every feature of the requirements is listed with how it is checked and the cover points
that show it was exercised. Status: **now** = a test exists and runs in ``make test``;
**planned** = the environment hook exists or is named, the test does not yet exist.
Expected values always come from the reference model (``dv/model``) or from onnxruntime,
never from the RTL. Tests are registered in ``dv/tests/tests.list``; names end in ``_v``
(Vision-inference) or ``_s`` (Sensor-hub).

Every top-level test runs from random initial state (``+verilator+rand+reset+2``) with
assertions on, a random AXI profile drawn from its seed (latency 1..200 cycles including a
fixed 200-cycle memory, reordering across IDs, interleaved read beats, random ready
backpressure on AR/AW/W and valid gaps on R/B), a cycle watchdog, and the full scoreboard
(memory image byte exact, records, ring order, write-before-record ordering, interrupts,
RING_CONS, no transaction outstanding at the end).

Features
--------

================================ ====================================== ===================== ======
feature                          how it is checked                      cover points          status
================================ ====================================== ===================== ======
BBCSR weight format              model decodes every image from the     ``cp_tiles``,         now
                                 scratchpad; encoder/decoder round      ``cp_sparsity``,
                                 trip in ``model_*``; dense, 50 %,      ``cp_empty``,
                                 block, empty rows, runs, single        ``x_mode_sp``
INT8 slot grouping               groups checked against the rule in     ``cp_split``          now
                                 ``model_*``; nz_macs of every record
INT32 accumulation               onnxruntime MatMulInteger /            layer shape points    now
                                 ConvInteger on the model
                                 (``xcheck_onnx``); output bytes of
                                 every layer test
Requantization, ReLU, clip       hand-computed cases (``model_*``);     ``cp_act``            now
                                 output bytes of every layer test
Matrix multiply                  ``matmul_v``, ``matmul_s``             ``cp_mode``           now
Convolution 1..7, stride 1/2,    ``conv1x1``, ``conv3x3_s1``,           ``cp_kh``, ``cp_kw``, now
dilation, padding                ``conv3x3_s2``, ``conv3x3_dil2``,      ``cp_stride``,
                                 ``conv_pad``, ``conv_rand``            ``cp_dil``,
                                                                        ``cp_pad``,
                                                                        ``x_k_stride``
Depthwise                        ``dw3x3_*``; block-diagonal image;     ``cp_mode``           now
                                 onnxruntime grouped ConvInteger
Dense and sparse INT8 weights    ``dense_int8_*``, ``sparse_*``         ``cp_sparsity``       now
Multi-slice K, partial block     random shapes (in_c past one K-slice,  ``cp_in_c``,          now
rows, partial pixel groups       out_c not a multiple of 4, pixels not  ``cp_out_c``,
                                 a multiple of the lanes)               ``cp_pixels``
3-D DMA, unaligned               ``dma_rand_*``: loads and stores,      ``cg_dma``:           now
                                 random alignment both sides, row and   ``x_dir_align``,
                                 plane gaps stay unwritten, ring wraps  ``cp_row_bytes``
AXI rules and limits             monitor on every top-level test        monitor peaks         now
                                 (INCR, 16 beats, 4 KiB, W count,       (printed)
                                 outstanding 32/16 and 4/2)
Completion records, ring order   scoreboard on every test               --                    now
Write responses before record    scoreboard on every test               --                    now
Done interrupt, W1C              every test: rise after record, level,  --                    now
                                 fall after clear
Descriptor checks, continue      ``desc_err_*``: unknown opcode,        --                    now
after an aborted command         BF16 compute, scratchpad overflow
Scrubber error outside a         ``scrub_ue_*``: double flip in a word  --                    now
command                          no command reads, found by the
                                 scrubber during stores; log holds it,
                                 records OK; with and without the
                                 SPM_UE abort policy
Reset under traffic              ``reset_traffic_*``: reset mid         --                    now
                                 command, PSLVERR during core reset,
                                 clean command after reset
Performance, INT8 1x1 conv       ``perf_conv1x1_v`` prints cycles,      --                    now
dense and 50 % sparse            utilization and sparse/dense ratio
Agent sanity                     ``axi_agent_*``: random manager vs     --                    now
                                 agent + monitor, read-back
SLVERR / DECERR on reads         ``rd_err_*``: DMA loads meet SLVERR    error-class points    now
                                 and DECERR ranges; model poisons the
                                 lanes, record POISONED, first error
RPOISON, DMA path                ``rd_err_*``: RPOISON lanes, unaligned error-class points    now
                                 destination, stores carry WPOISON
RPOISON through the array        ``ri_err_map`` poison ranges on        error-class points    planned
                                 operands; model carries poison to the
                                 output tile and counts
Write SLVERR / DECERR            ``ri_err_map`` write ranges            error-class points    planned
Format checks                    model reproduces each check with       per check             planned
                                 ``err_info`` and ``err_addr``;
                                 corrupt-image generator to write
Read-response watchdog, HUNG     agent latency above WDOG_RD            --                    planned
Stop-on-error and resume         model ``stop_on_err``                  --                    planned
Software abort                   CTRL.SW_ABORT mid command              --                    planned
SECDED, corrected counters,      register injection (INJ_*), CE_SPM /   --                    planned
o_irq_ce threshold               CE_ACC, IRQ_STATUS.CE
Descriptor queue parity, fatal   INJ_DQ, o_irq_fatal                    --                    planned
BF16 numerics                    ml-dtypes rounding in the cross-check  --                    planned
                                 (not in this release)
Pooling, PWL table, residual     not in this release (descriptor        --                    planned
                                 check rejects them: ``desc_err_*``)
16-beat read throughput against  ``dma_perf_vis`` (DMA unit bench):     --                    now
200 cycles                       fixed 200-cycle latency, R busy cycles
                                 printed (not a pass criterion)
Next command within 64 cycles    monitor read-address log after an      --                    planned
after a failed command           aborted command
================================ ====================================== ===================== ======

Races named by the requirements
-------------------------------

================================================ =================================== =======
race                                             how it will be provoked             status
================================================ =================================== =======
Uncorrectable word in the cycle a command aborts INJ_SPM armed with a double-bit     planned
for another reason                               mask while a format error is
                                                 pending; model expects the abort
                                                 class and the drain
Bus error on the last beat of a burst whose      ``ri_err_map`` read range covering  planned
earlier beats already reached the array          only the last beat of a weight or
                                                 activation burst; model poisons
                                                 just that lane
Count mismatch found after part of its block row corrupt header (POPCOUNT) placed    planned
was scheduled                                    after valid tiles of the same block
                                                 row; model gives the check, block
                                                 row and tile position
Back-to-back FP32 updates to one accumulator     BF16 layer with runs of absent      planned
across a run of absent tiles                     tiles (``SP_RUNS``) in one block
                                                 row (BF16 is not in this release)
Scrubber correcting a word that DMA writes in    scrubber at interval 1 over a       planned
the same cycle                                   region a DMA load writes; model
                                                 expects the DMA data
================================================ =================================== =======
