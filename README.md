# Rialto-NPU

Neural-network accelerator IP in SystemVerilog: a 32 x 16 INT8 multiply array (512 MACs per
cycle) with hardware zero-skipping on bitmap-compressed (BBCSR) weights, a 1 MiB SECDED
scratchpad with poison, a descriptor-driven command processor, and a 256-bit AXI4 manager
that carries poison (AXI5 RPOISON/WPOISON). One RTL, two shipped configurations.

Test command (what CI runs, after installing what it needs with `.ci/run`):

    make lint test elab formal

## Block diagram

```
       APB4 (i_pclk)                               AXI4 manager + poison (i_clk)
            |                                                  ^
      +-----v------+  csr / status   +-------------------------+---------+
      |  ri_ras    |<--------------->| ri_dma: AXI manager, 3-D DMA,     |
      | regs, CDC, |                 | read reorder buffer, watchdog     |
      | error log, |  +-----------+  +---+-----------------------+-------+
      | interrupts |  |  ri_cp    |<-----+ fetch / completion    | DMA rd/wr
      +------------+  | ring, DQ, |  tasks                       v
                      | loop nest |         +-----------------------------------+
                      +-+---+---+-+         | ri_spm: banks, SECDED, poison,    |
           weight jobs  |   |   | fills     | per-bank arbiters, scrubber       |
                        v   |   v           +--+---------+---------+---------+--+
                   +------+ | +-------+        | window  | weights | vpp rd/wr
                   |ri_wsd|<+-|ri_awin|<-------+         |         |
                   +--+---+ | +---+---+                  |         |
                tiles |     |     | activations          |         |
                   +--v----+|     v                      |         |
                   |ri_bsch+-->ri_mac (32 x 16)          |         |
                   +--+----+|     | products             |         |
             row tags |     |     v                      |         |
                      +-----+->ri_acc (2 banks) --> ri_vpp ---------+
                       vpp jobs
```

## Features in this release

- BBCSR weight images (4 x 4 tiles, 32-bit headers, column indices, block-row pointers with
  value offsets), every block row fetched in place; dense weights in the same format; INT8
  (one byte) and BF16 (two bytes) values.
- INT8 x INT8 into INT32 (wrapping) and BF16 x BF16 into FP32 (round to nearest even,
  subnormals flushed, canonical NaN, in the addition order the numerics chapter fixes):
  matrix multiply, convolution with kernels 1 to 7, stride 1 and 2, dilation and padding
  (pad value per layer), depthwise convolution as block-diagonal weights through the
  sparse path.
- INT4 weights with per-group scales (one of the requirements' next-release features,
  complete here): nibble-packed BBCSR values (two per byte, each tile byte-aligned), one
  BF16 scale per output channel and group of G = 32, 64, 128 or 256 K elements from a
  scale table in the scratchpad, W4A8 (INT8 activations, INT8 products) and W4A16 (BF16
  activations, BF16 products) at the INT8 and BF16 rates; K-slices never span a group; each
  accumulator holds a group partial and a binary32 running sum (SECDED, poison), and the
  group-end update `sum = fadd(sum, smul(partial, scale))` rounds once per step in the
  numerics chapter's order; sums take the binary32 output path; descriptor checks 0x70..0x73
  and 0x5C; band streaming and command overlap of INT4 layers.
- Slot packing of non-zeros from successive tiles into 32 slots per cycle (INT8), or two
  quads of BF16 non-zeros on eight BF16 MACs (one per four cells, the significand product
  on the cells' INT8 multipliers); segmented reduction into
  up to four row sums per lane (INT8) or FP32 quad sums; accumulator buffer in two
  ping-pong banks with SECDED words, poison bits, read-modify-write forwarding at every
  distance, and FP32 accumulate spacing at issue.
- Post-processor: per-channel INT32 or FP32 bias, requantization (32-bit multiplier,
  rounding shift, zero point, saturation) to INT8 or scaling and conversion to BF16,
  residual add (quantized INT8 add or FP32 add), ReLU, clipped ReLU and a 64-entry
  piecewise-linear table (parallel breakpoint compare), max, average and global-average
  pooling on whole scratchpad words (every lane busy), a per-pass parameter record cache
  at Vision-inference (a BF16 residual costs one read word per row), output through a
  transpose buffer.
- Scratchpad: word-interleaved banks, 64-bit sub-words {data, poison, 8 check bits}, SECDED
  correct-on-read with write-back, per-bank arbiters with starvation counters, scrubber;
  every requester drives its request from registers, and a command's record waits for
  every error report its writes can still raise (read-modify-write included); a bank
  holds its reads while its error queue lacks room, so no report is dropped, and each
  uncorrectable-word report names its requester.
- DMA: 3-D strided transfers at any byte alignment, INCR bursts of at most 16 beats that
  never cross 4 KiB, two load channels and a store channel with their own AXI IDs, a load
  task and a store task running at the same time, a shared read reorder buffer,
  outstanding limits per ID and in total, a watchdog on the age of every outstanding
  burst.
- Command processor: descriptor ring fetch into a parity-protected queue, descriptor checks,
  the loop nest (passes, pixel groups, K-slices of 16 INT8 or 8 BF16 tile columns, block
  rows; pool commands), in-order completion records written after every B response,
  completion interrupt, per-class abort policy, stop-on-error and resume, software abort;
  BF16 element alignment of every base and pitch checked (codes 0x60..0x69).
- Command overlap: a resident compute command with ``wait_prev = 0`` starts while the
  previous resident compute command's last accumulator banks drain through the
  post-processor (INT8 and BF16 in either order; each record keeps its own counts and
  errors; the errors chapter fixes aborts with two commands in flight).
- Band streaming: a compute layer whose input and output live in external memory
  (``ext_io``) runs in bands of output rows through two input and two output buffers in
  the scratchpad; the load of band n+1, the compute of band n and the store of band n-1
  overlap, with full/empty barriers per buffer, halo rows, stride and dilation handled,
  buffer placement checked by the descriptor check, and four barrier-wait counters
  (PERF_BAR_*) that show which stage bounds a layer.
- Reliability: parity with register-controlled injection on the descriptor queue and on
  every internal FIFO, queue and table of the errors chapter (30 storages, IDs 0..29;
  the register file refuses an injection that names no storage); first-error capture with a lost-report flag,
  corrected-error counters and threshold interrupt; level interrupts `o_irq_done`,
  `o_irq_ce`, `o_irq_fatal`.
- Registers on APB4 in their own clock domain (handshake CDC).
- Clock gating of the MAC array, the window buffers, the accumulator banks and the
  post-processor buffers through the clock-gate wrapper, with the test enable.
- RAM wrappers map arrays over 4,096 bits to the ASAP7 fakeram and fakeregfile macros,
  with simulation models of those macros used by every test; each wrapper takes the
  tiling with the fewest macros, then the least area.
- C register header and driver in `sw/`.

## Configurations

`ri_npu_top` parameter `CONFIG` (package `ri_cfg_pkg`):

| parameter | Vision-inference (`CONFIG=0`) | Sensor-hub (`CONFIG=1`) |
|---|---|---|
| weight slots x pixel lanes (INT8 MAC/cycle) | 32 x 16 (512) | 4 x 4 (16) |
| BF16 MAC/cycle (one per four cells) | 128 | 4 |
| activation window | 64 channels x 16 pixels, two buffers | 16 x 4, two buffers |
| scratchpad | 1 MiB, 16 banks of 256-bit words | 32 KiB, 4 banks of 64-bit words |
| accumulator buffer | 64 KiB, 2 banks | 4 KiB, 2 banks |
| AXI data width / outstanding reads / writes | 256 / 32 / 16 | 64 / 4 / 2 |
| descriptor queue | 16 entries | 4 entries |
| read reorder buffer | 256 beats | 64 beats |

## Layout

`rtl/` one folder per unit with its `.f` list (`rtl/ri_npu.f` for the whole block), `dv/`
environment, reference model, tests and unit testbenches, `doc/` specification in
reStructuredText (start at `doc/index.rst`), `syn/` timing constraints, `lint/` waivers
(each with its reason) and elaboration script, `sw/` register header and driver;
`rtl/common/macros/` holds behavioural models of the ASAP7 memory macros the RAM wrappers
instantiate, written here from the macros' pin lists.

## Make targets

- `make lint`: Verilator `-Wall` and slang on both configurations, Verible syntax and
  format check of every RTL file, the C driver with `-Wall -Wextra -Werror`.
- `make test`: every test of `dv/**/tests.list` (unit, floating-point cells against a C
  reference, top-level features and error paths; fixed seeds, random
  initial state, assertions on, cycle watchdogs), then the onnxruntime and ml-dtypes
  cross-check of the model; prints `N passed, N failed`. Performance tests fail below the
  requirements' targets.
- `make elab`: Yosys (read_slang) elaborates each configuration and fails on a latch, a
  combinational loop, an undriven or a multiply driven net.
- `make formal`: SymbiYosys proofs (k-induction) of the scratchpad bank arbiter (one grant,
  priority and promotion, bounded wait), the descriptor queue (occupancy, order, parity)
  and the outstanding-read and -write counters (limits, no underflow); any result other
  than PASS fails. Each property also runs as concurrent SVA in simulation (`fv_*` tests).
- `make coverage`: line and branch coverage of the RTL and cover-point hits from every
  top-level test of both configurations; fails below 90% of lines or branches, on a test
  plan bin not hit or on a report section it cannot read (exclusions, each with its
  reason, in `lint/coverage_waivers.vlt`); `make test COVERAGE=1` builds the top level
  with coverage so that `make coverage COVERAGE=1` only merges (not part of the CI
  command, see known issues).
- `make mutants`: the 30 planted one-line RTL faults of `dv/mutants/mutants.txt`
  (deliberate test bugs, planted in copies under `build/mutants/`, never in the product;
  one build per testbench and configuration, each fault a run-time select of the copy),
  each run against the test that must catch it; an error, an unwaived survivor or more
  than two waivers fail (not part of the CI command: 16.9 minutes). `make lint` checks
  that every row's line is still in the RTL.
- `make synth`: ASAP7 synthesis and setup timing of every unit of both configurations and
  of the whole block (hierarchically: the units' netlists linked for timing), with the
  RAM macros, and a check of each unit's input-to-output paths against
  `syn/io_paths_allowed.txt` (not part of the CI command: the Vision-inference units take
  up to 75 minutes each; `SYN_JOBS=n` runs n unit runs at once).
- `make pnr`: placement and routing of Sensor-hub unit by unit to every net routed, no
  router DRC violation and no negative setup (WC) or hold (BC) slack (not part of the CI
  command; it has not passed on this release, see known issues), then `make gls`.
- `make gls`: the Sensor-hub netlist of `make synth` (glue and ten repaired unit
  netlists) leaves reset from X in Icarus with every control output known, and passes the
  top-level test `conv1x1_s` in Verilator through the gate-level shell `dv/gls/ri_npu_top.sv`
  (not part of the CI command: about 45 minutes, most of it building the netlist).

## Measured results

Cycle figures come from simulation of the RTL; each row names the make target and test
that measured it, and each of these tests fails below its target.

| figure | target | measured | make target (test) |
|---|---|---|---|
| dense INT8 1x1 conv, 256 in, 128 out, 256 pixels, Vision-inference: MAC utilization | 90% | 97.5% (16,799 cycles) | `make test` (`perf_conv1x1_v`) |
| same layer, 50% random weight zeros: cycles relative to dense | at most 60% | 58.8% (9,870 cycles) | `make test` (`perf_conv1x1_v`) |
| dense BF16 128x128x128 matrix multiply, Vision-inference: utilization of 128 MACs | 85% | 96.8% (16,920 cycles) | `make test` (`perf_bf16_v`) |
| the same matrix multiply with a BF16 residual add | 85% | 96.8% (16,920 cycles) | `make test` (`perf_bf16_res_v`) |
| the dense 1x1 layer above with INT4 weights, G = 64, W4A8: MAC utilization; weight bytes read (decoder's scratchpad read grants x 32) beside the INT8 layer's | 90% | 97.5% (16,806 cycles); 724,032 bytes against 920,640 | `make test` (`perf_int4_a8_v`) |
| the dense 128x128x128 matrix multiply with INT4 weights, G = 128, W4A16: utilization of 128 MACs; weight bytes read beside the BF16 layer's | 85% | 96.8% (16,924 cycles); 224,320 bytes against 412,736 | `make test` (`perf_int4_a16_v`) |
| 3x3 stride-2 max pooling (pad 1) of a 64-channel 32x32 INT8 map, Vision-inference: input elements per cycle (window positions read, dispatch to record) | 80% of 16 (12.8) | 22.5 (141,376 in 6,284 cycles) | `make test` (`perf_pool_max_v`) |
| global average pooling of the same map | 80% of 16 (12.8) | 30.3 (65,536 in 2,163 cycles) | `make test` (`perf_pool_gap_v`) |
| MAC array idle cycles between two back-to-back independent resident 1x1 INT8 commands (command overlap), and between an INT8 and a BF16 one, Vision-inference | at most 64 | **128 / 125** (known issues) | `make test` (`perf_overlap_v`) |
| 16-beat DMA loads through the scratchpad arbiter against a fixed 200-cycle latency, Vision-inference: R-channel busy cycles | 85% | 99.5%; 99.7% with the scrubber reading every cycle | `make test` (`perf_dma_v`) |
| 16-beat reads of a band load into the scratchpad while the previous band computes (window fills, weight reads and post-processor traffic in the same bank arbiters), Vision-inference: R-channel busy cycles | 85% | 97.1% | `make test` (`ext_dma_v`) |
| next command's first read after the last response of a failed load / store | at most 64 cycles | 11 / 11 cycles (both configurations) | `make test` (`err_latency_v`, `err_latency_s`) |
| the same when the next command is a band-streaming one (its first band load) | at most 64 cycles | 15 / 15 cycles (both configurations) | `make test` (`err_latency_ext_v`, `err_latency_ext_s`) |
| the dense INT8 1x1 layer above with input and output in external memory (band streaming, 8 bands of 2 rows, 200-cycle memory latency), Vision-inference: MAC utilization, and barrier waits PERF_BAR_LOAD / IN / OUT / STORE | none in the requirements | 91.8% (17,844 cycles); 9,587 / 493 / 0 / 14,625 cycles | `make test` (`perf_ext_v`) |

Line and branch coverage (`make coverage`, both configurations merged, on the tree before
the last merges of this release; `lint/coverage_waivers.vlt`): lines 99.3% (6,292 of
6,336), branches 98.4% (2,009 of 2,042), every unit at or above 91.8%; the target fails
on 16 test-plan bins not hit on that tree (9 of them hit only by FIFO-injection tests that
failed there and pass now; 7 with no test then, which now have tests or a waiver with its
reason; not measured again on this tree: known issues).

Mutation testing (`make mutants`, 30 deliberate one-line faults drawn with shuf, table
`dv/mutants/mutants.txt`): 30 killed by their tests, 0 survived, 0 waived, 0 errors,
16.9 minutes, on an earlier tree of this release (before the last merges changed the
scratchpad's error queue, the accumulator's lane slices, the DMA engine and the
post-processor lane); not run again on this tree. Row M23 now names the accumulator's
control block, where its line moved; the table check of `make lint` passes on this tree.

Synthesis on ASAP7 (`make synth`: the stock OpenROAD flow's synthesis step per unit, the
resizer's electrical repair only (slew, capacitance, fanout; no timing-driven change),
then OpenSTA at the WC corner with a 2,500 ps core clock, the 10,000 ps APB clock and 30%
port delays; no placement, so no wire delay). The whole block is synthesized
hierarchically: `ri_npu_top` with the units as black boxes, linked in OpenSTA with the
unit netlists. RAM wrappers over 4,096 bits map to the platform's fakeram7 and
fakeregfile macros, the clock-gate wrapper to `ICGx1_ASAP7_75t_R`. This release changed
every unit; the table gives, per unit, the runs made on the unit's final RTL of this
release, and says where a figure is from earlier RTL. The whole blocks were not run again
on this release's RTL (known issues).

| unit | cells (Vision-inference / Sensor-hub) | macros | worst setup slack ps | RTL of the figure |
|---|---|---|---|---|
| ri_mac_top | not run / 10,941 (INT8 alone 10,316) | 0 | not run / +1152.2 | final |
| ri_bsch_top | not run / 51,017 (44,052 before INT4 weights) | 0 | not run / +624.9 (+718.7 before) | final at Sensor-hub |
| ri_awin_top | not run / 21,146 | 0 | not run / +914.6 | final |
| ri_wsd_top | 170,030 (earlier RTL) / 74,282 (62,069 before its last changes and INT4 weights) | 3 / 3 | +346.3 (earlier RTL) / +605.3 (+632.3 before) | final at Sensor-hub |
| ri_cp_top | 41,355 / 53,891 | | +665.6 / +686.7 | before command overlap, the alignment checks and INT4 weights |
| ri_dma_top | 171,515 (earlier RTL) / 49,476 | | +788.8 (earlier RTL) / +732.9 | final at Sensor-hub |
| ri_vpp_top | not run / 188,800 (789,626 on earlier RTL) | | not run / +120.3 | before INT4 weights (binary32 path selected by the layer's accumulator type) |
| ri_acc_top | 700,488 (earlier RTL) / 189,628 (78,052 before INT4 weights; lane slice ri_acc_lane 18,776 then) | 48 at Sensor-hub | +212.1 (earlier RTL) / +165.0 (+413.6 before) | final at Sensor-hub |
| ri_spm_top | not run / 24,658 | 8 (2 x fakeram7_2048x39 per bank) | not run / +257.1 | final at Sensor-hub (with the error-queue hold) |
| ri_ras_top | not run / 5,941 (6,043 on earlier RTL) | 0 | not run / +1241.2 | final at Sensor-hub |
| whole block | 3,324,240 / 555,811 | 233 / 84 | **-233.4** / +346.8 | before this release's changes |

Every run of the table meets setup at 400 MHz except the whole Vision-inference block;
no unit run has an input-to-output path other than the scratchpad's allowed ready path.
The integration guide (Synthesis) keeps the earlier runs with their paths.

Sensor-hub as a whole is 555,811 cells, above the 40,000 up to which its layout runs
whole, so `make pnr` lays it out unit by unit.

Layout (`make pnr`: the stock OpenROAD flow per Sensor-hub unit with `syn/pnr.mk` and
`syn/ri_unit_pnr.sdc`, WC and BC corners, resets timed), one call `bash syn/run_pnr.sh ras
mac`, every check of the script passed; ras is this tree's RTL, mac the RTL before its BF16
area change (MAC array chapter, Area):

| unit | cells | area um2 | utilization | setup (WC) ps | hold (BC) ps | DRC | unrouted | run time |
|---|---|---|---|---|---|---|---|---|
| ri_ras_top | 7,098 | 946.3 | 44.8% | +1102.0 | +31.1 | 0 | 0 | 52 min |
| ri_mac_top | 11,750 | 1,420.5 | 41.5% | +623.7 | +46.4 | 0 | 0 | 61 min |

awin was routed on earlier RTL (+552.8 ps setup, +30.5 ps hold); two runs of awin on this
tree's RTL (unchanged since) were killed in detailed route by the machine's memory limit
while test builds ran beside them (5.7 and 7.0 GB peak). On this release's RTL
the scratchpad (8 macros instead of 48) got through placement, clock tree and global
route; its detailed route was stopped at 60% of the first iteration (3,240 violations,
11 GB, 34 minutes) for lack of time (known issues; integration guide, Place and route).

## Known issues

Each line names what is missing or failing and why. Tests named `test:NAME` here are
reported but do not fail `make test`.

- Whole Vision-inference block: the last run (`make synth`, `top:0`, before this
  release's changes) failed setup by -233.4 ps after two attempts (first -301.2 ps): the
  decoder's base RAM output through its request address adder and the scratchpad's
  arbitration into the pooling reader, with the DMA store index at -74.7 ps on the same
  request. Every scratchpad requester now drives its request from registers (decoder, DMA,
  window, post-processor; the scratchpad's ready only enables registers), but the whole
  block was not run again on this RTL (a Vision-inference unit run takes up to 75
  minutes), so its slack and per-unit input report are not known.
- Units of this release not synthesized on their final RTL: the command processor at
  both configurations, every unit at Vision-inference (the decoder and the DMA engine were
  run on earlier RTL), and the whole blocks of both configurations (synthesis table). A
  run of every Sensor-hub unit and the whole Sensor-hub block on this RTL, followed by
  `make gls`, was started and stopped when the machine ran out of memory.
- Sensor-hub units above the 50,000 synthesized cells that a unit layout on this machine
  allows: the decoder 74,282 (flip-flop storage of the tile queue, value slots and
  metadata buffers, tile-queue parity, value realignment), the post-processor 188,800
  (below), the accumulator 189,628 with INT4 weights (78,052 before) and the scheduler
  51,017. The accumulator is four identical lane slices (ri_acc_lane, 18,776 cells
  before INT4 weights, not measured since) around the control, RAMs and report queue; the
  flow's hierarchical mode for a slice-plus-rest layout (syn/pnr.mk BLOCKS, a slice
  wrapper, linking the slice's netlist in the rest's timing run) is not set up. The DMA
  engine is 49,476, 524 cells under the limit.
- `make pnr` has not passed: of the ten Sensor-hub units, ras has a layout of this RTL and
  mac of the RTL before its BF16 area change; awin was routed on earlier RTL (its runs on
  this RTL were killed by the machine's memory limit), the scratchpad's run on this RTL was
  stopped in its first detailed-route iteration, and bsch, cp, dma, acc, wsd and vpp were
  not run (time, and the units above 50,000 cells).
- `make gls` was not run on this release's RTL (it needs the Sensor-hub netlists of
  `make synth`); on the earlier netlist the reset check and `conv1x1_s` passed in two
  separate runs, two-state and zero-delay on the synthesized, not the routed, netlist.
- BF16 MACs on the INT8 multipliers, after two attempts: the Sensor-hub MAC array is 10,941
  cells (`make synth`, mac:1), 6.1% above INT8 alone (10,316), against the 5% goal; the rest
  is the per-lane exponent, decode, normalization and special-case logic of each BF16 MAC
  (about 160 cells per MAC and lane; MAC array chapter, Area). Vision-inference was not
  synthesized on this arrangement (memory and time).
- `test:perf_overlap_v`: 128 / 125 MAC idle cycles (INT8 then INT8 / INT8 then BF16)
  against at most 64, after two attempts (the second, per-unit layer switching with B
  dispatched once the nest has handed out A's jobs, measured 142 / 126 and broke B's
  counts and output, so it was not kept): B's first weight job waits for the bank barrier
  (A's last-but-one post-processor job, 18 to 20 cycles after A's last group) and then
  carries the decoder's base-table load of the new weight image (about 80 of its 102
  cycles to the first tile), which the decoder starts only when it holds no work of A
  (command processor chapter, Command overlap).
- BF16 global average pooling runs at 4 input elements per cycle (one pixel per cycle:
  each channel waits out the two-cycle binary32 adder); the requirements set no BF16
  pooling target; INT8 pooling meets the 80% figure.
- A BF16 output with a BF16 residual still reads 1.5 words per row on the first job of each
  pass at Vision-inference (the record cache serves the later jobs) and on every job at
  Sensor-hub, which has no cache; the asserted BF16 residual figure is met.
- Storage outside the errors chapter's parity table: the DMA engine's client request
  FIFOs, completion B buffer and watchdog issue-time FIFOs, the decoder's cursor valid
  bits and epoch, and every state machine (control state; DMA chapter and decoder
  chapter, Limitations). After a W-order parity error (ID 28) records already handed to
  the completion writer whose W has not left are not written.
- `make coverage` was not run again after the tests for the test plan's missing bins were
  added (its run on this tree was stopped when the machine ran out of memory): the last
  figure (lines 99.3%, branches 98.4%) is from the tree before this release's last merges;
  the bins that had no test now have tests (`pol_*`, `pool_k4to7_*`, `scrub_ue_*`,
  `bf16_race_cov_*` for the new cg_race bin `fp32_raw`), each checked by the test's own
  assertions, not yet by the coverage report; cg_band `cp_wait_in.no` and
  `cp_wait_store.no` cannot be hit (every band-streaming command waits at both barriers
  for band 0) and are excluded in `lint/coverage_waivers.vlt`.
- `make coverage` and `make mutants` are not part of the CI command: the Vision-inference
  coverage build took 82 minutes on the shared machine and `make formal`'s descriptor
  queue proof hit its 600 s limit under that load, so the six targets' half hour on 8
  cores is not shown (`RI_CI_FULL=1 bash .ci/run` runs them).
- INT4 weights: of the units they changed, the decoder (74,282 cells, +605.3 ps), the
  scheduler (51,017 cells, +624.9 ps) and the accumulator (189,628 cells, +165.0 ps) were
  synthesized on this RTL at Sensor-hub only (`make synth`, wsd:1, bsch:1, acc:1); the
  command processor and post-processor, and every changed unit at Vision-inference, were
  not (memory and time), so their 400 MHz figure is not shown. The Sensor-hub accumulator
  grew from 78,052 cells to 189,628 (four smul cells and four binary32 sum adders per lane
  slice, sum forwarding) and the scheduler to 51,017, both above the 50,000 cells of a unit
  layout; the fold datapath was not yet shared with the BF16 accumulate adders.
- INT4 two-word accumulator entries split every accumulator row RAM into two half-depth
  macros so that a fold reads partial and sum in one cycle: Vision-inference goes from 80
  to 160 fakeregfile macros, Sensor-hub from 24 to 48 half-used ones (accumulator
  chapter); not synthesized.
- `test:int4_b2b_v`: the race it names (two group ends of one accumulator entry two cycles
  apart) does not occur at the top level: the decoder delivers a one-block-row group-end
  segment at most every 2.8 cycles (two metadata reads per segment, decoder chapter,
  Throughput); the accumulator's unit bench covers fold after fold at distances 2 to 8.
- `test:int4_ovl_v`: of the four overlapped pairs INT8 / W4A8 / BF16 / W4A16 / INT8, the
  W4A16 to INT8 pair did not overlap (the INT8 command's first group 10 cycles after the
  W4A16 record): the next command waits for the update path to empty, which a W4A16 fold
  holds 12 cycles after its port cycle, and then for its weight image's base-table load
  (the path of `perf_overlap_v` below), longer than the W4A16 command's last drain.
- The scheduler's two-entry scale-record buffer has parity that poisons a record, but no
  error report and no injection ID (the errors chapter's table has no row for it).
- An uncorrectable-error report of an INT4 fold can be dropped when the accumulator's
  report queue is full (the lost flag is set); before INT4 only a drain report could be.
- INT4 group-end jobs with one-tile segments take 2.8 decoder cycles per segment against
  2.4 without group ends (the scale record's metadata read); dense layers meet their
  targets (measured results). W4A8 with G = 32 on Vision-inference halves the K-slice but
  still fills the whole window buffer, so such layers may be bound by window fills (not
  measured).
- The reference model does not predict an uncorrectable scale-table word read by the
  decoder, the poisoned sums after a data-parity shot on the scale-record queue (ID 29),
  or an accumulator injection into an INT4 word (approximated as poisoning the sum).
- `rtl/wsd/ri_wsd_walker.sv` is 694 lines of logic against the coding standard's 600.
- `test:err_race_count_v`, `test:err_race_count_s`: the race "count mismatch after part
  of its block row was scheduled" cannot occur when the bad tile is in the first K-slice:
  the decoder checks a tile when it cuts it into a bundle and waits only for a free value
  slot (8 Vision-inference, 4 Sensor-hub), while a first-K-slice segment is at most 4 (2)
  bundles, cut in consecutive cycles, and a tile reaches the scheduler 7 to 9 cycles after
  its cut; the probe sees no delivery before the report. `err_race_count_ks_*` (bad tile
  in the second K-slice) provokes the race and passes.
- FIFO ID 15 (the accumulator's error-report queue) is written only by an uncorrectable
  accumulator report, and only one injection target can be armed at a time, so no test
  applies a shot to it (err_fifo checks that the shot stays armed and nothing is reported).
- `test:spmerr_burst_s`: under its burst of uncorrectable words at Sensor-hub no bank's
  error queue fills (at most 3 of 4 entries; every report arrives and the record is
  correct), so the race it names (a report pushed into a full queue's last entry) is not
  shown there (the unit bench's `spm_errstorm` fills the queues in both configurations).
- The random regression (`rand_v`, `rand_s`) runs its steps one after another (no command
  overlap); its software aborts hit resident commands only, and its write bus errors no
  band store.
- The reference model does not predict which lanes a data-field internal-FIFO parity error
  poisons (a cycle-level event: `err_fifo` and `err_fifo_res` compare those bytes by value
  and `err_fifo_res` requires one poisoned), the load ID (LOAD0/LOAD1) in a load report's
  info[7:4] (the DMA engine chapter does not say where the alternation starts), or an
  INJ_FIFO shot armed while a command runs; the tests hand it the cycle-level events
  (scrubber grants, the command executing at a descriptor-queue injection, the cycles of
  reports that meet) from the probe.
- Post-processor above the 50,000-cell layout limit at Sensor-hub: 188,800 cells
  (`make synth`, vpp:1; the lanes share one multiplier for requantization and binary32
  scaling). A lane alone is 30,003 cells, but the rest with the lanes as black boxes is
  73,482 (pooling reader 28,602, PWL table 14,097), so laying out the repeated lane once
  is not enough.
- `rtl/cp/ri_cp_exec.sv` is about 850 lines against the coding standard's 600 per module
  and repeats its front and back event capture; a split into a sequencer and a record
  module was written but not run at the top level, so it is not in this tree.
- The per-burst watchdog keeps the issue time of every outstanding burst (about 2,560
  flops at Vision-inference).
- Core reset with AXI transactions in flight forgets them: the interconnect must be reset
  with the core or drained first (see the integration chapter).
- The CI command (`make lint test elab formal`) on a clean clone of this tree (its last RTL
  and test change; later commits change README and fold a repeated comparison of
  dv/py/xcheck.py into one function, run on its own with the same result) with an empty HOME, 8 cores: 23
  minutes in all, lint, pip install, `make test` (473 passed, 0 failed, 6 known failures),
  `make elab` and `make formal` (12 tasks PASS); the requirements aim lint, test and elab at
  ten minutes.