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
  never cross 4 KiB, two load channels and a store channel with their own AXI IDs, a shared
  read reorder buffer, outstanding limits per ID and in total, a watchdog on the age of
  every outstanding burst.
- Command processor: descriptor ring fetch into a parity-protected queue, descriptor checks,
  the loop nest (passes, pixel groups, K-slices of 16 INT8 or 8 BF16 tile columns, block
  rows; pool commands), in-order completion records written after every B response,
  completion interrupt, per-class abort policy, stop-on-error and resume, software abort.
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
(each with its reason) and elaboration script, `sw/` register header and driver.

## Make targets

- `make lint`: Verilator `-Wall` and slang on both configurations, Verible syntax and
  format check of every RTL file, the C driver with `-Wall -Wextra -Werror`.
- `make test`: every test of `dv/**/tests.list` (unit and top-level, fixed seeds, random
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
  top-level test of both configurations (not part of the CI command: about 16 minutes).

## Measured results

Cycle figures come from simulation of the RTL; each row names the make target and test
that measured it.

| figure | target | measured | make target (test) |
|---|---|---|---|
| dense INT8 1x1 conv, 256 in, 128 out, 256 pixels, Vision-inference: MAC utilization | 90% | 97.9% (16,743 cycles) | `make test` (`perf_conv1x1_v`) |
| same layer, 50% random weight zeros: cycles relative to dense | at most 60% | 59.0% (9,877 cycles) | `make test` (`perf_conv1x1_v`) |
| RTL line / branch coverage from the top-level tests of both configurations | 90% | 97.1% / 96.6% | `make coverage` |
| 16-beat DMA reads against a fixed 200-cycle memory latency, Vision-inference: R-channel busy cycles from first to last beat (including the first latency) | 85% | 100.0% (91.1%) | `make test` (`dma_perf_vis`) |

Unit-by-unit synthesis on ASAP7 (`make synth`: the stock OpenROAD flow's synthesis step,
then OpenSTA at the WC corner with a 2,500 ps clock and 30% port delays; no placement, so no
wire delay; RAM wrappers of the accumulator and the reorder buffer black-boxed and not timed):

| unit | config | cells | worst setup slack (ps) |
|---|---|---|---|
| ri_mac_top | Sensor-hub | 10,316 | +1482.6 |
| ri_bsch_top | Sensor-hub | 31,128 | +738.7 |
| ri_awin_top | Sensor-hub | 21,103 | +939.0 |
| ri_wsd_top | Sensor-hub | 104,267 | +133.5 |
| ri_cp_top | Sensor-hub | 36,826 | +455.4 |
| ri_dma_top | Sensor-hub | 40,374 | +532.8 |
| ri_vpp_top | Sensor-hub | 50,522 | +423.1 |
| ri_acc_top | Sensor-hub | 38,153 | +448.4 |
| ri_mac_top | Vision-inference | 318,875 | +1429.4 |
| ri_bsch_top | Vision-inference | 141,061 | +670.9 |

## Known issues

Each line names what is missing or failing and why. Tests named `test:NAME` here are
reported but do not fail `make test`.

- BF16 (MAC mode, window, quad packing, FP32 accumulate, BF16 output) is not built: the
  descriptor check rejects BF16 commands; the BF16 matmul performance target is not measured.
- The PWL activation table, pooling and residual add are not built: such descriptors are
  rejected with a DESC error.
- External band streaming (`ext_io`) is not built: compute operands must be resident in the
  scratchpad.
- Parity on internal data FIFOs and injection target 4 (internal data FIFO) are not built:
  only the descriptor queue, the loop-nest job FIFOs, the window request queues and the
  scheduler's group queue carry parity; an armed FIFO injection never completes.
- RAM wrappers above 4,096 bits are not mapped to ASAP7 macros, so the whole block is not
  synthesized, placed or routed (`make pnr` does not exist); timing is from unit synthesis
  without wire delay, and the Vision-inference units other than mac and bsch are not timed.
- Several units have combinational input-to-output paths (bsch, wsd, cp, dma in the
  synthesis report) that chain across units at the top level and are not timed there.
- The mutant target of the requirements (30 planted one-line faults) is not built.
- Coverage is measured by `make coverage` but is not part of the CI command (about 16
  minutes); 6 of the RTL's 10 cover properties (same-cycle error reports in the accumulator
  and the command processor, fetch and record waits, a dropped scratchpad report) and one
  DMA alignment cross (store from an odd external to an aligned scratchpad address) are not
  hit by the tests.
- No clock gating is instantiated: the clock-gate wrapper exists but no unit uses it.
- The five races named by the requirements, error responses on writes, RPOISON through the
  array, format-check aborts, watchdog, software abort, SECDED injection at the top level
  and the next-command-within-64-cycles latency have no top-level test yet.
- The accumulator reports one error per cycle and holds one more: when a held report, the
  update path and the drain path all have one in the same cycle, the drain report is merged
  (class and source kept, its address and detail lost; the data is still poisoned).
- No test withholds a descriptor-fetch or record-write response, so the HUNG path after
  such a timeout is not exercised (the AXI agent cannot withhold one).
- The read-response watchdog restarts at every completion on its ID, so it bounds the time
  without progress, not the age of each burst.
- Core reset with AXI transactions in flight forgets them: the interconnect must be reset
  with the core or drained first (see the integration chapter).
