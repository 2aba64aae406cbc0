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
- Slot packing of non-zeros from successive tiles into 32 slots per cycle (INT8), or two
  quads of BF16 non-zeros on eight BF16 MACs (one per four cells); segmented reduction into
  up to four row sums per lane (INT8) or FP32 quad sums; accumulator buffer in two
  ping-pong banks with SECDED words, poison bits, read-modify-write forwarding at every
  distance, and FP32 accumulate spacing at issue.
- Post-processor: per-channel INT32 or FP32 bias, requantization (32-bit multiplier,
  rounding shift, zero point, saturation) to INT8 or scaling and conversion to BF16,
  residual add (quantized INT8 add or FP32 add), ReLU, clipped ReLU and a 64-entry
  piecewise-linear table (parallel breakpoint compare), max, average and global-average
  pooling, output through a transpose buffer.
- Scratchpad: word-interleaved banks, 64-bit sub-words {data, poison, 8 check bits}, SECDED
  correct-on-read with write-back, per-bank arbiters with starvation counters, scrubber.
- DMA: 3-D strided transfers at any byte alignment, INCR bursts of at most 16 beats that
  never cross 4 KiB, two load channels and a store channel with their own AXI IDs, a load
  task and a store task running at the same time, a shared read reorder buffer,
  outstanding limits per ID and in total, a watchdog on the age of every outstanding
  burst.
- Command processor: descriptor ring fetch into a parity-protected queue, descriptor checks,
  the loop nest (passes, pixel groups, K-slices of 16 INT8 or 8 BF16 tile columns, block
  rows; pool commands), in-order completion records written after every B response,
  completion interrupt, per-class abort policy, stop-on-error and resume, software abort.
- Band streaming: a compute layer whose input and output live in external memory
  (``ext_io``) runs in bands of output rows through two input and two output buffers in
  the scratchpad; the load of band n+1, the compute of band n and the store of band n-1
  overlap, with full/empty barriers per buffer, halo rows, stride and dilation handled,
  buffer placement checked by the descriptor check, and four barrier-wait counters
  (PERF_BAR_*) that show which stage bounds a layer.
- Reliability: parity with register-controlled injection on the descriptor queue and the
  internal FIFOs listed in the errors chapter; first-error capture with a lost-report flag,
  corrected-error counters and threshold interrupt; level interrupts `o_irq_done`,
  `o_irq_ce`, `o_irq_fatal`.
- Registers on APB4 in their own clock domain (handshake CDC).
- Clock gating of the MAC array, the window buffers, the accumulator banks and the
  post-processor buffers through the clock-gate wrapper, with the test enable.
- RAM wrappers map arrays over 4,096 bits to the ASAP7 fakeram and fakeregfile macros,
  with simulation models of those macros used by every test.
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
  top-level test of both configurations (not part of the CI command).
- `make synth`: ASAP7 synthesis and setup timing of every unit of both configurations and
  of the whole block, with the RAM macros, and a check of each unit's input-to-output
  paths against `syn/io_paths_allowed.txt` (not part of the CI command: hours, and the
  whole Vision-inference block does not fit this machine's memory).

## Measured results

Cycle figures come from simulation of the RTL; each row names the make target and test
that measured it, and each of these tests fails below its target.

| figure | target | measured | make target (test) |
|---|---|---|---|
| dense INT8 1x1 conv, 256 in, 128 out, 256 pixels, Vision-inference: MAC utilization | 90% | 97.7% (16,765 cycles) | `make test` (`perf_conv1x1_v`) |
| same layer, 50% random weight zeros: cycles relative to dense | at most 60% | 58.7% (9,836 cycles) | `make test` (`perf_conv1x1_v`) |
| dense BF16 128x128x128 matrix multiply, Vision-inference: utilization of 128 MACs | 85% | 97.0% (16,884 cycles) | `make test` (`perf_bf16_v`) |
| 16-beat DMA loads through the scratchpad arbiter against a fixed 200-cycle latency, Vision-inference: R-channel busy cycles | 85% | 99.5%; 99.7% with the scrubber reading every cycle | `make test` (`perf_dma_v`) |
| 16-beat reads of a band load into the scratchpad while the previous band computes (window fills, weight reads and post-processor traffic in the same bank arbiters), Vision-inference: R-channel busy cycles | 85% | 97.1% | `make test` (`ext_dma_v`) |
| next command's first read after the last response of a failed load / store | at most 64 cycles | 11 / 11 cycles (both configurations) | `make test` (`err_latency_v`, `err_latency_s`) |
| the dense INT8 1x1 layer above with input and output in external memory (band streaming, 8 bands of 2 rows, 200-cycle memory latency), Vision-inference: MAC utilization, and barrier waits PERF_BAR_LOAD / IN / OUT / STORE | none in the requirements | 91.8% (17,844 cycles); 9,587 / 493 / 0 / 14,625 cycles | `make test` (`perf_ext_v`) |

Line and branch coverage (`make coverage`) was not run on this tree.

Synthesis on ASAP7 (`make synth`: the stock OpenROAD flow's synthesis step, then OpenSTA
at the WC corner with a 2,500 ps core clock, the 10,000 ps APB clock and 30% port delays;
no placement, so no wire delay). RAM wrappers over 4,096 bits map to the platform's
fakeram7 and fakeregfile macros (Vision-inference: 128 fakeram7_2048x39 for the
scratchpad, 93 fakeregfile_128x64, 12 fakeregfile_32x46; Sensor-hub: 48 fakeram7_256x32,
36 fakeregfile_32x46). The unit runs below were made on each unit's final RTL before
integration, except spm and ras (unchanged units); the whole-block figure is of the tree
before the units' changes in this release (integration guide, Synthesis):

| unit | config | cells | worst setup slack (ps) |
|---|---|---|---|
| ri_mac_top | Vision-inference / Sensor-hub | 382,538 / 12,614 | +254.7 / +307.7 (input port into the clock-gate latch; register to register +1,104.6) |
| ri_bsch_top | Vision-inference / Sensor-hub | 152,712 / 32,150 | +647.3 / +944.3 |
| ri_wsd_top | Sensor-hub | 82,243 | +393.3 |
| ri_awin_top | Sensor-hub | 20,896 | +471.3 |
| ri_acc_top | Sensor-hub | 83,149 | +352.2 |
| ri_spm_top | Vision-inference / Sensor-hub | 274,031 / 24,378 | +114.9 / +254.8 |
| ri_ras_top | Vision-inference / Sensor-hub | 5,513 / 5,313 | +1,318.7 / +1,278.9 |
| whole Sensor-hub block (earlier units) | Sensor-hub | 343,353 (84 macros), 65,735 um2 | +187.6 |

## Known issues

Each line names what is missing or failing and why. Tests named `test:NAME` here are
reported but do not fail `make test`.

- The whole Vision-inference block was not synthesized: Yosys ran out of memory in
  technology mapping after 1 h 26 min on the 24 GiB machine; Vision-inference timing rests
  on the unit runs, and the post-processor, decoder, window, accumulator, DMA engine and
  command processor of Vision-inference were not re-timed on their final RTL.
- The Vision-inference weight stream decoder failed timing on the RTL before its rework
  (worst setup slack -304.2 ps, 40 levels into its error report); its reworked RTL was
  timed at Sensor-hub only.
- Sensor-hub is about 343,000 cells, far above the 40,000 up to which its layout runs
  whole, and `make pnr` does not exist: no placement, routing, hold or fast-corner check.
- The unit input-to-output path check of `make synth` was last run on the tree before the
  units registered their outputs (it then found paths in spm, acc, dma, cp, wsd, bsch and
  vpp); the designers' cone checks in Yosys find none left except the allowed scratchpad
  paths, but `make synth` was not re-run.
- The clock-gate wrapper is a latch and an AND gate, not mapped to the ASAP7 integrated
  clock-gating cell.
- The BF16 MACs have their own multipliers beside the INT8 ones (Vision-inference MAC array
  382,538 cells against 318,875 for INT8 alone).
- The pooling reader reads four channels of one pixel per cycle: a quarter of the lanes'
  rate at Vision-inference.
- A BF16 output with a BF16 residual reads 1.5 words per row through the post-processor's
  single read port, below one row per cycle.
- FIFOs without parity: the decoder's segment queue, metadata buffers, tag and owner
  queues and cursor tables; the scheduler's tile queue; the post-processor's table and
  drain buffer; the DMA row and realigner job FIFOs, store read-response FIFO, B tracker
  and W-order FIFO (errors chapter). FIFO IDs 3 and 10 have no FIFO: an injection aimed at
  them never completes.
- The mutant target of the requirements (30 planted one-line faults) is not built.
- Coverage is not part of the CI command and was not measured on this tree.
- `test:err_race_count_v`, `test:err_race_count_s`: the race "count mismatch after part
  of its block row was scheduled" cannot occur when the bad tile is in the first K-slice:
  the decoder checks a tile when it cuts it into a bundle and waits only for a free value
  slot (8 Vision-inference, 4 Sensor-hub), while a first-K-slice segment is at most 4 (2)
  bundles, cut in consecutive cycles, and a tile reaches the scheduler 7 to 9 cycles after
  its cut; the probe sees no delivery before the report. `err_race_count_ks_*` (bad tile
  in the second K-slice) provokes the race and passes.
- BF16 tensors must be element-aligned (even bases and pitches, data-formats chapter);
  the descriptor check does not test it, and an odd output address trips a
  post-processor assertion in simulation.
- The next command's first read after a failed command when that command is a
  band-streaming one (its first band load, about 16 cycles after the last response)
  comes from reading the RTL; `err_latency_*` measure DMA commands only.
- The band-streaming error tests show that band n computes while band n+1's load fails
  from bus traffic, the MAC probe and the barrier rules; no probe reports the band index,
  and the error coverage has no bin for that race.
- The reference model keeps poison per byte for DMA commands: the scratchpad's rule that
  a partly written lane keeps its old poison, and per-bus-lane WPOISON of unaligned
  stores, are modelled for band streaming and post-processor writes only.
- The reference model does not model policy aborts, write errors, watchdogs, injection or
  software abort: those tests compute the expected record from the specification.
- The model's format-check addresses (COL_RANGE and COL_ORDER, PTR_ORDER) differ from the
  decoder chapter, and it compares subnormal BF16 clip bounds and breakpoints without
  flushing them; the tests use the chapter's values and avoid subnormal bounds.
- The accumulator assumes a command starts only after the previous one has drained (INT8
  and BF16 groups never share its pipeline; asserted).
- The per-burst watchdog keeps the issue time of every outstanding burst (about 2,560
  flops at Vision-inference).
- Core reset with AXI transactions in flight forgets them: the interconnect must be reset
  with the core or drained first (see the integration chapter).
- The CI command (`make lint test elab formal`) took 16 min 9 s on an 8-core machine from a
  clean clone; the requirements aim lint, test and elab at ten minutes.
