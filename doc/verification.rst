Verification environment
========================

The environment checks the block against one transaction-level reference model written
from this specification (data formats, numerics, compute dataflow and register chapters),
never from the RTL. It is made of plain layered SystemVerilog classes run under Verilator;
there is no UVM and no factory, phase or configuration-database machinery.

Layout
------

============== ==============================================================================
folder         contents
============== ==============================================================================
``dv/tb``      interfaces (``ri_axi_if``, ``ri_apb_if``, ``ri_irq_if``), the configuration
               package of a build (``ri_tb_cfg_pkg``), the top-level testbench
               ``ri_tb_top``, the model-only testbench ``ri_tb_model``, the agent sanity
               testbench ``ri_tb_axi`` and the file lists ``tb.f`` and ``model.f``
``dv/model``   ``ri_model_pkg``: sparse memory, BBCSR encoder/decoder with the format
               checks, slot-grouping rule, layer and DMA transactions with their descriptor
               encoding and checks, error map, reference model
``dv/env``     ``ri_env_pkg``: AXI memory agent and protocol monitor, AXI manager
               (agent sanity only), APB agent, interrupt monitor, generators, scoreboard,
               coverage, the environment container
``dv/tests``   ``ri_tests_pkg``: test base and test classes, ``tests.list``
``dv/py``      ``xcheck.py``: onnxruntime cross-check of the model's accumulators
============== ==============================================================================

One class per file; each folder has one package file that includes them.

Configuration
-------------

A build serves one configuration: ``ri_tb_cfg_pkg::CFG`` is Sensor-hub when
``RI_CONFIG_SENSOR`` is defined and Vision-inference otherwise. ``ri_tb_top`` passes the
matching ``CONFIG`` to ``ri_npu_top``; the AXI interface and every class take the data
width from the same package, so virtual interface types match the DUT.

Clocks and reset
----------------

The core clock runs at 400 MHz (2.5 ns), the APB clock at 100 MHz with a period of
10.07 ns and an odd start offset, so the two phases drift through every alignment. Both
resets are driven by the test. Tests run with ``+verilator+rand+reset+2``: every register
and RAM starts random. Because the scratchpad RAMs start random (with random check bits),
every test first loads each scratchpad region it will read or partly write; the model
reports an environment error when a command would read a lane no command wrote.

Agents
------

AXI memory agent (``ri_axi_mem_agent``)
  Subordinate on the DUT's manager port, one ``step()`` per core clock edge: it samples
  the handshakes of the cycle that ended and drives the next cycle with non-blocking
  updates. Storage is a sparse byte memory (``ri_sparse_mem``); bytes never written read
  as a fixed function of their address. Read bursts are queued per ID with a latency drawn
  from a range (``ri_axi_cfg``: short, long random, fixed 200 cycles, or wide); each cycle
  the agent picks at random among the IDs whose head burst is due, so responses reorder
  across IDs and stay in order within an ID; beats of different IDs interleave unless the
  profile forbids it. Write bursts are applied by strobe when the address and last beat
  have both arrived (data may precede the address), and B responses are reordered across
  IDs the same way. AR, AW and W ready are dropped at random; R and B valid have random
  gaps. ``ri_err_map`` address ranges answer SLVERR/DECERR (read or write) or set RPOISON
  on a 64-bit lane; the model reads the same map.

AXI monitor (``ri_axi_monitor``)
  Passive. Checks INCR only, at most 16 beats, full-width beats, no 4 KiB crossing, valid
  held and payload stable until ready, W beats = AWLEN+1 with WLAST exactly on the last,
  no strobe below the start address, no response on an idle ID, outstanding reads and
  writes within the configuration's limits (32/16 Vision-inference, 4/2 Sensor-hub), no X
  on valid and ready. Records every write burst (bytes, poison, address/last-beat/response
  cycles and reset epoch) and every read address.

APB agent (``ri_apb_agent``)
  Manager on the APB clock: ``write``/``read`` with PSLVERR capture, serialized by a
  semaphore, with a wait-state limit so a hung access is an error, not a hang.

Interrupt monitor (``ri_irq_monitor``)
  Records rising and falling edges of ``o_irq_done``, ``o_irq_ce`` and ``o_irq_fatal``
  and flags X after reset.

Reference model
---------------

``ri_ref_model`` keeps its own copy of external memory and a scratchpad image with one
poison flag and one "defined" flag per byte. ``doorbell(prod)`` executes descriptors from
the consumer index up to the producer index in ring order:

* descriptor checks of the data-formats chapter (DESC error, command not executed);
* DMA: 3-D copies byte by byte, poison carried per byte, poisoned lanes counted;
* compute: the BBCSR image is decoded from the scratchpad with the format checks (FORMAT
  error with ``err_info`` and ``err_addr``); the loop nest of the compute dataflow
  chapter runs pixel groups x K-slices x block rows; each (block row, K-slice) segment is
  cut into slot groups by ``ri_slot_groups`` and every slot adds ``value x window[column]``
  into the INT32 accumulator of its row tag (wrapping); window columns come from the
  im2col rule with padding positions reading ``pad_value``; then requantization, ReLU or
  clipped ReLU, and the output bytes in HWC layout; poison follows operands to outputs;
* completion record: tag, status, error class, desc_index, poison_count and
  ``nz_macs`` = pixel groups x stored weights x NUM_LANES (every stored non-zero of the
  streamed block rows once per pass and pixel group); ``cycles`` is not predicted;
* the bytes the block must write to external memory (DMA stores and records), each with
  the command that writes it; the record's cycles field is "don't care".

Scoreboard
----------

``ri_scoreboard`` judges only bus traffic of the current reset epoch:

* memory image, byte exact by strobe: every expected byte written with the expected value
  and poison, no other byte written;
* completion records matched per ring slot in write order (slots are reused when the ring
  wraps), field by field, ``cycles`` non-zero, reserved bits zero;
* records written in ring order, and each only after the B response of every write of its
  command;
* ``o_irq_done`` rises only after a record of an ``irq_en`` command was written, is high
  at the end, and falls once ``IRQ_STATUS.DONE`` is cleared; ``o_irq_fatal`` and
  ``o_irq_ce`` stay low unless the test expects them;
* the test compares ``RING_CONS`` with the model's consumer index and requires no AXI
  transaction outstanding at the end.

Generators and coverage
-----------------------

``ri_gen_layer`` (one ``randomize()`` of scalars per layer: mode, kernel 1..7, stride,
dilation, padding, sizes, activation, pitches, pad value), ``ri_gen_dma`` (3-D shape, both
alignments, row and plane gaps), ``ri_gen_wmat`` (dense, 50 % random, 2x2 block patterns
in whole present/absent tiles, empty block rows, runs of absent tiles, one non-zero per
tile; padding channels zero; depthwise block diagonal), ``ri_gen_params`` (bias,
multiplier, shift, zero point, clip bounds). Arrays are filled with ``$urandom`` after the
scalar randomization. ``ri_coverage`` holds the layer and DMA covergroups; read them from
a ``--coverage-user`` build with ``verilator_coverage``.

Python cross-check
------------------

``ri_tb_model`` runs random small layers of every mode and sparsity pattern through the
model alone (no DUT, seconds), checks the BBCSR encoder against the decoder, the slot
groups against their definition and the requantization against hand-computed cases, and
dumps input, weights and accumulators. ``dv/py/xcheck.py`` rebuilds each layer as an ONNX
``ConvInteger`` (grouped for depthwise) or ``MatMulInteger`` graph, runs onnxruntime and
compares every INT32 accumulator exactly; it prints ``N passed, N failed``.

Running
-------

``make test`` runs every ``tests.list``. One test by hand, from the repository root::

  verilator --binary --timing --assert -Wno-fatal -j 4 --x-assign unique \
    --x-initial unique -f dv/tb/tb.f --top-module ri_tb_top -Mdir build/tb_vision
  build/tb_vision/Vri_tb_top +TEST=layer +MODE=1 +K=3 +SEED=14 +verilator+rand+reset+2

Add ``+define+RI_CONFIG_SENSOR`` for Sensor-hub. ``+AXI_TRACE`` and ``+APB_TRACE`` print
every bus transaction.

Unit testbenches
----------------

Only the hardest units have a testbench of their own, each written from its chapter by
someone other than the unit's designer, with an independent model:

================== ==========================================================================
folder             checks
================== ==========================================================================
``dv/unit/bsch``   bitmap scheduler: all 2^16 patterns through the encoder, the grouping rule,
                   every slot's value, row tag and window column, delay-line alignment, the
                   window barrier, flush and reset under traffic, issue rate
``dv/unit/acc``    accumulator buffer: exact sums against a model for every issue distance
                   1..6 to one entry, INT32 wrap, ping-pong hand-over, flush, reset under
                   traffic, single and double flips injected into stored words
``dv/unit/spm``    scratchpad: random traffic on every port, one grant per bank, starvation
                   bound, fixed priority and promotion, read-modify-write, injection, scrubber
``dv/unit/dma``    DMA engine: random 3-D shapes and alignments against a responder that
                   reorders across IDs and applies backpressure, byte-exact compare, poison
                   per lane, AXI rules, read throughput at 200 cycles of latency
``dv/unit/common`` common cells: FIFO, CDC, synchronizers, SECDED (every single and random
                   double flips), arbiter fairness, popcount, leading-zero count, RAMs
================== ==========================================================================

Formal proofs
-------------

``make formal`` runs ``dv/formal/run_formal.sh``: SymbiYosys k-induction proofs of the
scratchpad bank arbiter (one grant, no grant without request, priority and promotion,
bounded wait of ``starve_limit + 35`` cycles), the descriptor queue (occupancy, order of a
tracked entry, parity detection) and the outstanding-read and -write counters (limits per
ID and in total, no underflow, count equals issued minus completed), each with a cover
task. Any result other than PASS fails the run. Each property is also written as concurrent
SVA in its harness and run in simulation by the ``fv_*`` tests of ``make test``.

Coverage
--------

``make coverage`` (``dv/bin/coverage.py``) builds ``ri_tb_top`` for both configurations with
Verilator line and user coverage, runs every top-level test, merges the data and reports
the RTL lines and branches covered per unit and in total, and every covergroup bin and
cover property with its hit count. Exclusions are in ``lint/coverage_waivers.vlt``, each
with its reason. The unit testbenches are not part of the merge.
