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
- `make mutants`: the 30 planted one-line RTL faults of `dv/mutants/mutants.txt`
  (deliberate test bugs, each applied to a copy under `build/mutants/`, never to the
  product), each run against the test that must catch it; an error or an unwaived
  survivor fails (not part of the CI command: about 27 minutes).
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
| dense INT8 1x1 conv, 256 in, 128 out, 256 pixels, Vision-inference: MAC utilization | 90% | 97.7% (16,765 cycles) | `make test` (`perf_conv1x1_v`) |
| same layer, 50% random weight zeros: cycles relative to dense | at most 60% | 58.7% (9,836 cycles) | `make test` (`perf_conv1x1_v`) |
| dense BF16 128x128x128 matrix multiply, Vision-inference: utilization of 128 MACs | 85% | 97.0% (16,884 cycles) | `make test` (`perf_bf16_v`) |
| 16-beat DMA loads through the scratchpad arbiter against a fixed 200-cycle latency, Vision-inference: R-channel busy cycles | 85% | 99.5%; 99.7% with the scrubber reading every cycle | `make test` (`perf_dma_v`) |
| 16-beat reads of a band load into the scratchpad while the previous band computes (window fills, weight reads and post-processor traffic in the same bank arbiters), Vision-inference: R-channel busy cycles | 85% | 97.1% | `make test` (`ext_dma_v`) |
| next command's first read after the last response of a failed load / store | at most 64 cycles | 11 / 11 cycles (both configurations) | `make test` (`err_latency_v`, `err_latency_s`) |
| the dense INT8 1x1 layer above with input and output in external memory (band streaming, 8 bands of 2 rows, 200-cycle memory latency), Vision-inference: MAC utilization, and barrier waits PERF_BAR_LOAD / IN / OUT / STORE | none in the requirements | 91.8% (17,844 cycles); 9,587 / 493 / 0 / 14,625 cycles | `make test` (`perf_ext_v`) |

Line and branch coverage (`make coverage`) was not run on this tree.

Mutation testing (`make mutants`, 30 deliberate one-line faults drawn with shuf, table
`dv/mutants/mutants.txt`): 27 killed by their tests, 0 survived, 3 waived (known issues),
0 errors, 26.7 minutes, on the tree before the decoder's timing rework; its one row in
the reworked decoder (M10) was run again on the final RTL and is killed.

Synthesis on ASAP7 (`make synth`: the stock OpenROAD flow's synthesis step per unit, the
resizer's electrical repair only (slew, capacitance, fanout; no timing-driven change),
then OpenSTA at the WC corner with a 2,500 ps core clock, the 10,000 ps APB clock and 30%
port delays; no placement, so no wire delay). The whole block is synthesized
hierarchically: `ri_npu_top` with the units as black boxes, linked in OpenSTA with the
unit netlists, so every unit-to-unit path is timed through real gates. RAM wrappers over
4,096 bits map to the platform's fakeram7 and fakeregfile macros (84 macros at
Sensor-hub, 233 at Vision-inference); the clock-gate wrapper maps to
`ICGx1_ASAP7_75t_R`. Every unit of both configurations and the whole Sensor-hub block meet
setup at 400 MHz; the whole Vision-inference block fails by -233.4 ps (known issues). No
unit has an input-to-output path other than the scratchpad's allowed ready path. All runs
are of this release's RTL, except the Vision-inference block, linked before the DMA
engine's WLAST register got its reset (integration guide, Synthesis):

| unit | cells (Vision-inference / Sensor-hub) | area um2 | worst setup slack ps | register to register ps |
|---|---|---|---|---|
| ri_mac_top | 384,653 / 12,350 | 46,602 / 1,505 | +1221.6 / +1365.0 | +1221.6 / +1414.2 |
| ri_bsch_top | 152,712 / 32,150 | 18,674 / 4,309 | +647.3 / +944.3 | +647.3 / +1241.0 |
| ri_awin_top | 633,144 / 21,292 | 66,338 / 2,872 | +879.8 / +907.2 | +1501.7 / +1532.1 |
| ri_wsd_top | 175,481 / 83,727 | 22,738 / 11,038 | +385.7 / +643.6 | +387.7 / +863.7 |
| ri_cp_top | 41,355 / 53,891 | 6,957 / 7,866 | +665.6 / +686.7 | +1269.1 / +1197.0 |
| ri_dma_top | 166,097 / 48,047 | 25,217 / 7,015 | +740.1 / +829.5 | +1155.3 / +1367.0 |
| ri_vpp_top | 789,626 / 190,323 | 97,747 / 23,868 | +204.3 / +210.6 | +355.1 / +563.5 |
| ri_acc_top | 700,488 / 83,627 | 109,957 / 13,100 | +212.1 / +407.8 | +212.1 / +571.0 |
| ri_spm_top | 274,031 / 24,378 | 464,888 / 19,602 | +114.9 / +254.8 | +1061.2 / +1010.9 |
| ri_ras_top | 6,043 / 6,014 | 868 / 884 | +1306.4 / +1260.1 | +1926.5 / +1846.1 |
| whole block | 3,324,240 / 555,811 | 860,060 / 92,059 | **-233.4** / +346.8 | **-233.4** / +346.8 |

Sensor-hub as a whole is 555,811 cells, above the 40,000 up to which its layout runs
whole, so `make pnr` lays it out unit by unit.

Layout (`make pnr`: the stock OpenROAD flow per Sensor-hub unit with `syn/pnr.mk` and
`syn/ri_unit_pnr.sdc`, WC and BC corners, resets timed): ras, mac and awin are routed with
0 DRC violations, every net routed, setup +1094.0 / +849.8 / +552.8 ps at WC and hold
+31.2 / +46.6 / +30.5 ps at BC; the scratchpad's detailed route ran out of memory twice and
six units were not run (known issues; integration guide, Place and route).

## Known issues

Each line names what is missing or failing and why. Tests named `test:NAME` here are
reported but do not fail `make test`.

- Whole Vision-inference block fails setup by -233.4 ps after two attempts
  (`make synth`, `top:0`, timing log; the first link -301.2 ps): the decoder's base RAM
  output through its request address adder, the scratchpad's combinational arbitration and
  the pooling reader's position counter behind its read ready, in one cycle; the DMA store
  index fails by -74.7 ps on the same request. Proposed: drive the decoder's request
  address from a register. The run was stopped before its per-unit input report ended
  (spm, vpp, wsd not reported). Every unit and the Sensor-hub block meet timing.
- `make pnr` has not passed: ras, mac and awin of Sensor-hub are routed and meet every
  check; the scratchpad's detailed route ran out of memory twice (16 GB limit, then the
  machine's memory shared with a timing run), and bsch, cp, dma, acc, wsd and vpp were
  not run (time; the three largest likely need more than the machine's 24 GB).
- `make gls` did not run end to end on one netlist: on the final Sensor-hub netlist the
  reset check passed (`bash syn/run_gls.sh reset`, 153 s) and `conv1x1_s` passed after a
  rebuild of the DMA engine's part and the bench only (the other unit builds from the
  previous netlist, whose units were unchanged). The Verilator test is two-state and
  zero-delay on the synthesized, not the routed, netlist; `err_race_scrub` and
  `err_race_count` cannot run on it (two probed nets have no netlist net). An earlier
  netlist failed the reset check on `o_axi_wlast` (now reset with WVALID).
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
- `make mutants` waives three mutants, one more than the requirements allow: two are
  equivalent by reasoning (a reset value never read, a NaN bypass that gives the same
  canonical NaN) but eqy cannot prove them (it matches registers by name and the fault
  changes a register no output sees); the third, a FIFO ID 11 injection steered to the
  other of its two storages, is visible only to an injection armed within a few tens of
  cycles, which the registers cannot aim at.
- `make mutants` and `make coverage` are not part of the CI command (the mutants took
  26.7 minutes; the coverage builds alone take about 25 minutes at Vision-inference), so
  CI does not run two of the targets the requirements add once every unit runs at the
  top level.
- Line and branch coverage was not measured on this tree: in the coverage builds of
  `make coverage` the leading-zero counter's combinational immediate assertions see
  values that have not settled (the instrumented model evaluates the counter's tree in
  another order) and stop the tests, at time 0 and later; the deferred form
  (`assert final`) did not change that, and no coverage figure was taken.
- `test:err_rmw_ue_s`: a DMA load whose only scratchpad write is partial over a sub-word
  with an uncorrectable error completes OK: the read-modify-write's SPM_UE report comes
  after the load's record is taken (it does reach the first-error capture), where the
  errors chapter makes the load POISONED (`err_rmw_ue_long_s`, the same write as a
  load's first write, passes).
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
- The CI command (`make lint test elab formal`) took 14 min 57 s on an 8-core machine from a
  clean clone; the requirements aim lint, test and elab at ten minutes.
