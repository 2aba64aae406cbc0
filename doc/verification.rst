Verification environment
========================

The environment checks the block against one transaction-level reference model written
from this specification (data formats, numerics, compute dataflow and register chapters),
never from the RTL; the model is itself cross-checked against onnxruntime, ml-dtypes and
the C reference of the floating-point bench. It is made of plain layered SystemVerilog
classes run under Verilator; there is no UVM and no phase or configuration-database
machinery. A test is chosen by ``+TEST=<name>`` through plain functions that map the name
to its class (``ri_tests_pkg``, ``ri_tests_err``, ``ri_tests_feat``).

Layout
------

============== ==============================================================================
folder         contents
============== ==============================================================================
``dv/tb``      interfaces (``ri_axi_if``, ``ri_apb_if``, ``ri_irq_if`` with the probes of
               internal nets), the configuration package of a build (``ri_tb_cfg_pkg``),
               the top-level testbench ``ri_tb_top``, the model-only testbench
               ``ri_tb_model``, the agent sanity testbench ``ri_tb_axi`` and the file lists
               ``tb.f`` and ``model.f``
``dv/model``   ``ri_model_pkg``: sparse memory, BBCSR encoder/decoder with the format
               checks, INT8 and BF16 slot-grouping rules, binary32/BF16 operations
               (``ri_fp``), output path with requantization, residual and activation table
               (``ri_outpath``), layer and DMA transactions with their descriptor encoding
               and checks, the fault map shared with the agent (``ri_err_map``), reference
               model
``dv/env``     ``ri_env_pkg``: AXI memory agent and protocol monitor, AXI manager
               (agent sanity only), APB agent, interrupt monitor, probe monitor,
               generators, scoreboard, coverage and error coverage, the environment
               container
``dv/tests``   ``ri_tests_pkg``: test base, error-path test base and the test classes
               (the error-path and feature tests selected through ``ri_tests_err`` and
               ``ri_tests_feat``); ``tests.list`` and ``err/tests.list``
``dv/unit``    unit testbenches with their own models and test lists (below)
``dv/formal``  proof harnesses, their SymbiYosys scripts and ``tests.list`` (the harnesses
               run in simulation)
``dv/py``      ``xcheck.py``: onnxruntime and ml-dtypes cross-check of the model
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
  gaps. Faults come from ``ri_err_map``, shared with the model and the tests:

  * address ranges: a read beat overlapping a range answers its SLVERR or DECERR, RPOISON
    is set on every 64-bit lane overlapping a poison range, and a write burst
    overlapping a range answers its B with the range's response. The reference model
    reads the same ranges and predicts their effect;
  * burst rules, matched when the agent accepts an address: the n-th (or every) burst of
    a chosen ID and start-address range gets, on a chosen beat, on every beat or on its
    last beat, a chosen response (SLVERR or DECERR) and RPOISON on chosen lanes, or a
    chosen B response; and its read data (the whole burst, or the chosen beat only) or
    its B can be withheld for a number of cycles or until ``release_all()``. Every firing
    is logged with the cycle its address was accepted and the cycle its chosen beat or B
    was accepted, so a test can check the alignment it aimed at. The model matches the
    same rules against its own bursts (Reference model, errors, below).

  A write burst answered with SLVERR or DECERR is not applied to memory; withholding a B
  delays only the response (the data is applied when the last beat arrives).
  ``ri_axi_cfg`` holds the
  profile: latencies, backpressure and gap percentages, interleaving and reordering, a
  random profile drawn from the seed (short, long random 20..200, fixed 200 or wide
  1..60 cycles) and an ideal one (latency 1, no backpressure) for tests that measure
  the block rather than the bus.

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

Probe monitor (``ri_probe_mon``)
  Passive, every core cycle, on the probes of ``ri_irq_if``: read-only views of internal
  nets driven by ``ri_tb_top`` through hierarchical references (the units' ports as wired
  in the top level and the scrubber's request handshake inside the scratchpad). Always
  logged: every error report of the eight ``ERRI_*`` inputs (cycle, index, class,
  source, address, detail), flush pulses, rising and falling edges of the DMA abort,
  software-abort pulses, edges of the command processor's busy flag, and every
  completion record handed to the completion writer (cycle and tag: the command
  processor's ``rec_push`` and ``rec_ready``, ``rec.tag``). Each error report carries the
  band sequencer's counts of finished band loads and band stores at that cycle
  (``ri_cp_band`` ``n_ld_r`` and ``n_sd_r``): loads and stores each run one band at a
  time in band order, so during a band-streaming command the count is the index of the
  band whose load or store is in progress, and the band-streaming error tests report the
  failing band from it. Logged only while a test sets ``log_dense``: DMA scratchpad write
  handshakes and scrubber read grants with their word addresses, tile deliveries to the
  scheduler and MAC issue cycles (``p_mac_valid``, one per slot group issued).
  The race, alignment and abort tests read these logs to show that the cycle relation
  they aim at happened; nothing is compared with the RTL's own expectations.

Reference model
---------------

``ri_ref_model`` keeps its own copy of external memory and a scratchpad image with one
poison flag and one "defined" flag per byte. ``doorbell(prod)`` executes descriptors from
the consumer index up to the producer index in ring order:

* descriptor checks of the data-formats chapter (DESC error, command not executed), in
  the order and with the codes of the command processor chapter's table (opcode,
  reserved bits with the lowest such word, DMA, shape, pool, BF16 element-alignment codes
  0x60..0x69, the INT4 codes 0x70..0x73 and the band-streaming codes 0x50..0x5C last;
  ``wt_gsel``, ``scale_base`` and ``scale_pitch`` count as reserved without
  ``wt_int4``, and ``wt_int4`` in a pool command; the FP8 fields of word 0 [15:10] are
  fields of a compute command only, a format bit without its enabling field is reserved,
  and the FP8 codes 0x78..0x7A follow the reserved-bit and ``ext_io`` checks before every
  other check): every rejected record's
  ``err_info`` (descriptor word and code) and ``err_addr`` (the descriptor address) are
  predicted and compared;
* descriptor word 0 bit 9 ``wait_prev``: the model executes commands in ring order
  whatever it says; the environment's descriptor builders set it (``ri_layer`` and
  ``ri_dma_op``), and a test clears it only on a command that reads nothing an earlier
  command writes. The model checks that rule (formats chapter, Command overlap): a
  resident compute command with ``wait_prev = 0`` after a resident compute command must
  not read a scratchpad lane (input rows, weight image, parameter records and table,
  INT4 scale table, residual rows) written by the commands it may overlap (the chain of
  resident compute
  commands back to the last one that waited); such stimulus is reported as an error.
  Per compute command it also counts the slot groups issued over all pixel groups
  (``cmd_groups``), which the overlap tests use to split the MAC issue cycles between
  two commands;
* DMA: 3-D copies row by row and burst by burst, as the DMA engine chapter cuts the
  bursts (at most 16 beats, none across 4 KiB). Poison is per 64-bit lane: an R beat's
  RPOISON lanes (fault-map ranges and rules, or a lane holding a byte stored poisoned), an
  error response poisoning the whole beat; a scratchpad lane a row covers whole takes the
  poison of the bytes the row writes into it, one it covers in part keeps its old poison
  ORed with them; a store sets WPOISON on each 64-bit lane of a beat that receives a byte
  of a poisoned scratchpad lane. ``poison_count`` counts, row by row, the poisoned lanes of
  the scratchpad writes (load) or of the W beats (store);
* compute: the BBCSR image is decoded from the scratchpad with the format checks (FORMAT
  error with ``err_info`` and ``err_addr``); the loop nest of the compute dataflow
  chapter runs pixel groups x K-slices x block rows; each (block row, K-slice) segment is
  cut into slot groups by ``ri_slot_groups`` and every slot adds ``value x window[column]``
  into the INT32 accumulator of its row tag (wrapping); window columns come from the
  im2col rule with padding positions reading ``pad_value``. BF16 layers follow the BF16
  grouping rule: each group adds its quad sums ``(p0 + p1) + (p2 + p3)`` into the
  binary32 accumulator with the operations of ``ri_fp`` (integer arithmetic on bit
  patterns, round to nearest even, flush to zero, canonical NaN). The output path
  (``ri_outpath``) then gives INT8 or BF16 outputs from either operand type:
  requantization or the binary32 bias and scale, optional residual add, ReLU, clipped
  ReLU or the PWL activation table (a subnormal BF16 clip bound or breakpoint read as zero
  of its sign), output bytes in HWC layout. Pool commands (max,
  average, global average) are computed from the scratchpad directly. Poison follows
  operands, parameter records, residual elements and table entries to the outputs;
* FP8 (``fp8``, ``out_fp8``; numerics chapter, FP8; dataflow chapter, Slot grouping
  (FP8)): the image and the tensors hold one byte per value as for INT8 (K-slices of
  ``WIN_CH/4`` tile columns, padding positions reading ``pad_value[7:0]``); each segment is
  cut into FP8 groups of up to four quads of different rows (one at Sensor-hub,
  ``ri_slot_groups::fp8_groups``), every present position's product is
  ``ri_fp8::fmul8`` of the weight and activation in their own formats, and each quad sum
  ``(p0 + p1) + (p2 + p3)`` is added into the binary32 accumulator with ``fadd`` in stream
  order, as for BF16. The output path gives INT8 and BF16 outputs by the steps of
  binary32 accumulators, and FP8 outputs of every operand type (``ri_outpath::fp8_y`` and
  ``fp8_act``): ``f`` from ``i2f(acc + bias)`` or ``fadd(acc, bias)``, ``fmul`` by the FP32
  scale, ``fadd`` of the residual element read in the output format, ``ri_fp8::f2f8`` with
  the layer's overflow rule, then ReLU, clipped ReLU (bounds compared by value, a
  selected bound written as ``f2f8(bf2f(bound))``) or the PWL table on ``f8bf(y)``;
* INT4 weights (``wt_int4``; numerics chapter, INT4 weights; dataflow chapter, Loop nest
  and Weight groups): the image is decoded with nibble values (``ceil(count/2)`` bytes a
  tile, the padding nibble ignored, VAL_BYTES on those byte counts), each sign-extended
  to INT8 (W4A8) or converted exactly to BF16 (W4A16); K-slices are ``min(G/4, KS)``
  tile columns (``ri_layer::ks_cols``). Each (entry, row, lane) keeps a group partial
  (INT32 wrapping, or binary32 quad sums in stream order through the INT8 and BF16
  segment code) with its poison and presence, and a binary32 sum ``A`` from ``+0.0``. At
  the end of each group (the last K-slice of the group, for every block row, also one
  without a tile in that K-slice) every present partial folds: ``t = smul(P, s)``
  (``ri_fp::smul_i`` / ``smul_f``: the exact product rounded once), ``A = fadd(A, t)``,
  the partial empties; a partial is present when a slot group wrote it (W4A8: a tile of
  the block row in the group, all four rows; W4A16: a stored element of that row in the
  group). The model takes a stored zero nibble as a stored value, so it makes its
  partial present (the numerics chapter's "non-zero weight" read as the bitmap's stored
  element). The scale of row ``r`` comes from the record at ``S + b*scale_pitch + 8*g``
  in the scratchpad image; a poisoned record (64-bit lane) or partial poisons ``t`` and
  so ``A``; a record of a partial that is not present poisons nothing. The sums take
  the binary32 output path (FP32 bias and scale) whatever ``dtype``. Passes of ``E/2``
  block rows do not change any value (each accumulator's order is its K order), so the
  model does not cut them. Group-end null tiles are counted as slot groups without valid
  slots (statistics only); ``nz_macs`` stays valid slots x lanes. Every group-end
  segment (with tiles, or the null tile of a block row in the job's range) of every
  pixel group reads its record's scratchpad word on the metadata port
  (``scale_read``): a corrected sub-word of the word counts in CE_SPM, an uncorrectable
  one is reported once (SPM_UE, source SPM, the word's address, requester
  ``SPM_P_WMETA``, the sub-word) and written back poisoned, so the record takes its
  sub-word's poison from then on and its scales the data as stored. A data-field shot
  on the scale-record queue (FIFO ID 29) armed between commands poisons the first record
  the command pushes, the record of its first group-end segment in stream order (first
  pixel group, first group-end K-slice, first block row of the job's range), so exactly
  the sums that fold with it are poisoned; its control field aborts the command
  (FIFO_CTRL). An accumulator injection on an INT4 command (``int4_acc_inject``) goes to
  the first write of word 0 (row 0, lane 0) in the first pixel group's slot-group
  stream: a partial write of a group without group end (W4A8: every such group writes
  all four rows, W4A16: a group with a quad of row 0) or the sum write of a fold with
  row 0 present. A fold followed within 6 (W4A8) or 5 (W4A16) groups by a partial write
  of row 0 (the partial write lands 6 or 5 cycles earlier in the pipeline than the sum
  write), and a word read again by its entry within the forwarding distance (5 groups
  for W4A8 partials, 6 for W4A16 partials and for sums: it may take the clean forwarded
  value), are stimulus errors; otherwise one flipped bit counts in CE_ACC and two report
  ACC_UE and poison output channel ``4b`` of the first pixel (its value not predicted).
  The records the decoder reads (every block row and group) must be defined lanes. Band
  streaming runs the same loop nest band by band with the table resident;
* band streaming (compute with ``ext_io``, dataflow chapter, Band streaming): the
  band-streaming descriptor checks in the data-formats chapter's order after the others;
  then, band after band, the band's load (input rows ``r0 .. r1-1``
  from external memory into input buffer ``n mod 2``, bus errors and RPOISON as for a DMA
  load), the loop nest over the band's pixels with the band's window and output bases
  (padding on the layer's coordinates, residual resident), and the band's store (the
  ``out_w*out_pix_pitch`` bytes of each row to external memory; WPOISON per bus lane when
  any byte of it came from a poisoned scratchpad lane). Run in this order the stages leave
  the scratchpad as the overlapped stages do, since each stage touches only its own buffer
  and the barriers order the accesses to one buffer: each buffer ends with what the last
  band that used it left, so a DMA store of a buffer after the command is predicted byte
  for byte. Pixel groups never span bands, so ``nz_macs`` counts pixel groups band by
  band; the status is POISONED when a band load met a bus error or RPOISON (class RD_BUS
  or RPOISON, the first one) or a written lane is poisoned. The barrier-wait counters are
  not predicted. ``ri_test_ext`` checks this part of the model on every layer against a
  resident run of the same layer in a second model instance (external output rows, the
  last band in each buffer, ``nz_macs`` per band);
* completion record: tag, status, error class, desc_index, poison_count and
  ``nz_macs`` = pixel groups x stored weights x NUM_LANES (every stored non-zero of the
  streamed block rows once per pass and pixel group); ``cycles`` is not predicted.
  ``poison_count`` of a compute or pool command counts the poisoned 64-bit sub-words of
  the post-processor's writes, as its chapter defines them (transpose buffer and write
  port): per job (one output-channel pass over one pixel group) and pixel, the pixel's
  channels of the pass are written word by word, and the command processor adds up each
  write's poisoned sub-words, so a lane written by two writes (two pixels or two passes
  sharing it, or two bands of band streaming rewriting an output buffer) counts twice;
  a DMA command counts the poisoned lanes it wrote, row by row. A scratchpad lane written
  in part by a DMA or band load row or a post-processor write keeps its old poison ORed
  with the write's (scratchpad chapter, read-modify-write); one written whole takes the
  write's poison;
* the bytes the block must write to external memory (DMA stores and records), each with
  the command that writes it; the record's cycles field is "don't care".

Errors (errors chapter, register chapter). The model predicts, for each command, the
record (status, class, ``err_info``, ``err_addr``, counts), the error reports in order
(``ri_errlog_model``: the first-error capture ERR_FIRST0..3 with MULTI) and the
interrupt events (IRQ_STATUS DONE, CE, FATAL, CMD_ERR) from the stimulus the test hands
it:

* the fault map (``ri_bus_faults``): read responses per beat and RPOISON per lane (address
  ranges, and burst rules matched with the model's own count of matching bursts), write
  responses per B, and withheld responses against ``WDOG_RD``/``WDOG_WR`` and
  ``DRAIN_LIMIT`` (a hold within 600 cycles of a limit is a stimulus error). Load data
  errors report RD_BUS before RPOISON per beat; a store B error aborts with WR_BUS (burst
  address, ``{STORE, BRESP}``); a timeout aborts a load or store with TIMEOUT (the burst's
  address) and is logged only on the fetch and record IDs; past ``DRAIN_LIMIT`` it is
  HUNG: the command and the ones after it get no record and the consumer index stops. A
  descriptor fetch with an error response or RPOISON is rejected (tag 0, the descriptor
  address); a record B error is logged only and the record is not applied;
* ``ERR_POLICY`` (``set_policy``): the first data error of a class whose bit is set aborts
  the command; the record names the command's first error;
* a software abort (``sw_abort(idx, at)``): the command at ring index ``idx`` aborts with
  SW_ABORT after ``at`` bytes of its transfer (compute and pool commands at their start);
* scratchpad SECDED injection (``inject_spm``, INJ_CTRL target 1): the first sub-word of
  the next load is stored with the mask's codeword bits flipped; a store reading it
  corrects one bit (CE_SPM, IRQ_STATUS.CE from ``CE_THRESH``) or reports two as SPM_UE
  (word address, sub-word) and returns the sub-word poisoned, written back poisoned; a
  partial write of it is read-modify-written (counted, or reported and left poisoned).
  With ``every`` (INJ_CTRL.EVERY) the first written sub-word of every word a load
  writes is stored so until ``inject_spm_off``;
* internal FIFO parity injection (``inject_fifo(id, ctrl)``, INJ_CTRL target 4, armed
  while the block is idle, before the doorbell): the errors chapter's table is in
  ``ri_fifo_par`` (``outcome``: the field really flipped, the report's class, source and
  detail, the outcome under the policy in force; ``writes``: which command kind writes
  the storage). The first command of the model's order that writes the storage takes
  the shot: a resident compute command (IDs 0..14, 16, 18, 20; 17 with a residual, 19
  with the activation table, 29 with INT4 weights), a store (22, 24, 26, 27; 25 also a
  load), a load (21), the next descriptor fetch (23) or the next AXI write burst (28: a
  store's first burst or a completion record). The model predicts the report (address
  0), the command's abort, POISONED completion, rejected descriptor (ID 23 data:
  ABORTED, RPOISON, tag 0, with the DMA report first and MULTI) or the fatal stop
  (CTRL_PAR: no record from that command on, RING_CONS stops; ID 28 leaves its burst
  outstanding), with the records, error log and interrupt events that follow, and
  whether the shot is still armed (``fifo_inj_armed``: ID 15 with no uncorrectable
  accumulator word). Which lanes a data-field error poisons depends on the entry the shot
  lands in, a cycle-level event: the model leaves the poison of the lanes that command
  writes (and the poison count of its record, ``pc_dc``) open, with at least one
  poisoned output lane of a compute command; a store that reads all of those lanes is
  POISONED with its poison count and the bytes' WPOISON open (``exp_pois_dc``: the test
  compares those bytes by value). A pool command, the DMA storages of band streaming,
  a load of several rows with a data error, a compute read of such a lane and ID 15 with
  an accumulator report are stimulus errors;
* an internal FIFO shot armed while a command runs (``inject_fifo_mid(idx, id, ctrl,
  in_cmd)``, declared before the doorbell): the errors chapter gives the shot to the
  next write of the storage after the arm, and whether the command at ring index
  ``idx`` still writes it after the arm is a cycle-level event that the test hands the
  model (``in_cmd``) and checks from the bus (``err_inj_mid``: the store's bursts after
  the arm, INJ_CTRL.ARM, where the poisoned bytes lie). ``in_cmd`` = 1: ``idx`` takes
  the shot with the outcome of ``ri_fifo_par``, the poison of every lane it writes left
  open for a data field (a load: every row), the report's order against the command's
  other reports open; a command kind that never writes the storage is a stimulus error.
  ``in_cmd`` = 0: the shot is armed from the end of ``idx`` on, as between commands.
  IDs 23 and 28 are not predicted mid-command (the descriptor fetch runs ahead of
  execution; earlier commands' records share the W-order FIFO);
* descriptor-queue parity (``inject_dq(idx)``, INJ_CTRL target 3): the test hands the
  model the observed event, that the flipped descriptor was fetched while ring index
  ``idx`` executed (STATUS); the model reports DQ_PARITY (source CP, the tag of ``idx``)
  and stops: ``idx`` and every later command get no record (their external bytes may be
  written, their scratchpad bytes are undefined), RING_CONS stays at ``idx``, FATAL;
* the scrubber (``scrub_read(w, before_cmd)``): the test hands the model every scrubber
  grant the probe logged (word address, in grant order), and for a grant that came
  before a command's write of the word that command (the probe's DMA write grants). One
  flipped bit is counted in CE_SPM and written back, two are reported (SPM_UE, source
  SCRUB, requester 8, the sub-word) to the error log only and the sub-word is written
  back poisoned; a read granted before a write met the error that write removed, and its
  write-back is dropped (drop rule). Scrubber reports change no record; their order
  against reports of commands running meanwhile is open, and so is the tag at capture.
  A scrubber read of an undefined word is a stimulus error;
* the order of reports that meet (``observed_reports(idx, class, index, cycle)``): which
  of two reports of one command reaches the command processor first is a cycle-level
  event; the test hands the model the probe's reports with their cycles and ``ERRI_*``
  indices, and the model applies the chapter's precedence (first by cycle, then the
  lowest index) to the record's first error and the error log's order. A predicted
  uncorrectable read not seen (the abort stopped the read) leaves the word as planted; any
  other difference between the predicted and the observed reports is an error.

The outputs of an aborted command are undefined (its scratchpad bytes unknown, its
external bytes may be written with any value or not at all); its statistics are not
predicted. A report is kept as certain and in place, certain only, or possible (bursts
already issued when a command aborts, bursts of the two load IDs whose order is not
fixed, a descriptor fetch running ahead of earlier commands, a scrubber report); the
capture is checked only where the first report and MULTI are determined. The detail
and address of a completed (POISONED) command's first error are predicted when its first
report is certain in place. The load ID in ``info[7:4]`` of a load's data-error and
timeout reports is predicted: the bursts of each load task (a DMA load, or one band's
load) go to LOAD0, LOAD1, LOAD0, ... from the task's first burst (DMA engine chapter,
Load path), and a burst rule naming one load ID selects the bursts of that ID in order.
Not predicted: reads of an injected scratchpad word by compute units other than the
decoder's scale reads; which lanes a data-field FIFO error poisons (above); the syndrome
of an uncorrectable word. Format checks follow the decoder chapter (priority order, block row,
position and the address of the pointer, header or column index); with several K-slices
the model reports the first failure in block-row order, while the decoder streams every
block row's first K-slice first.

Scoreboard
----------

``ri_scoreboard`` judges only bus traffic of the current reset epoch:

* memory image, byte exact by strobe: every expected byte written with the expected value
  and poison, no other byte written; bytes a test marks as undefined (outputs of an
  aborted command) may be written with any value or not at all;
* completion records matched per ring slot in write order (slots are reused when the ring
  wraps), field by field, ``cycles`` non-zero, reserved bits zero; the poison count and
  ``nz_macs`` of an aborted command ("the statistics so far") are not compared, except
  for a rejected descriptor (both zero);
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
dilation, padding, sizes, activation, pitches, pad value; operand type, output format,
residual and a pinned activation are plain knobs outside the randomization; pool
commands from ``make_pool()``), ``ri_gen_dma`` (3-D shape, both alignments, row and plane
gaps), ``ri_gen_wmat`` (INT8 or BF16; dense, 50 % random, 2x2 block patterns in whole
present/absent tiles, empty block rows, runs of absent tiles, one non-zero per tile;
padding channels zero; depthwise block diagonal; BF16 values normal and of moderate
range, or a chosen percentage from the special classes: subnormals, signed zeros,
infinities, NaNs, huge and tiny magnitudes, cancelling pairs), ``ri_gen_params``
(INT8: bias, multiplier, shift, zero point, clip bounds; BF16 operands or output:
binary32 bias and scale and BF16 clip bounds; residual fields; activation tables
approximating sigmoid, tanh or GELU, or random, sometimes with breakpoints out of
order; INT4 scale tables with ``gen_scales``: positive normal scales 1/8 .. 2, both
signs, a special mix with signed zeros, subnormals, large and tiny magnitudes and an
occasional infinity or NaN, or all zero, and the table pitch ``8*NG`` plus a slack).
INT4 weights come from ``ri_gen_wmat`` with the same presence patterns and values
-8..-1, 1..7 (``ri_wmat::set_zero_stored`` marks a stored zero nibble); ``ri_gen_layer``
sets ``wt_int4`` and draws ``wt_gsel`` 0..3 (``fix_gsel`` pins it). ``ri_test_base``
places, hooks (``scale_hook``) and loads the scale table of an INT4 layer on a 256-byte
boundary (``queue_scales``; ``feat_sc_ext`` is its external copy) and gives INT4 layers
FP32 parameter records scaled for the expected sums. FP8 layers: ``ri_gen_layer``
copies its FP8 knobs (``fp8``, ``act_e5m2``, ``wt_e5m2``, ``out_fp8``, ``out_e5m2``,
``e5m2_inf``; clear unless an FP8 test sets them) and draws an FP8 pad value (+0 or a
normal value of the activation format); ``ri_gen_wmat::gen_fp8`` puts an FP8 byte of the
weight format at every position ``gen`` draws non-zero, and ``fp8_val`` draws values of
magnitude 1/8 .. 8 or, with a chosen percentage, subnormals, signed zeros, the largest
finite value, E5M2 infinities, NaNs, large values and the negative of the previous value;
``ri_test_base`` fills FP8 input and residual tensors with them (padding channels with
positive normal values) and gives FP8 operands binary32 records and FP8 outputs the
BF16-output record and table. Arrays are filled with ``$urandom`` after the scalar
randomization.

``ri_coverage`` holds ``cg_layer`` and ``cg_dma`` (shapes, sparsity, tile and group
statistics of the model, DMA shapes and alignment), ``cg_feat`` (operand type, output
format, activation and table, pool kind and kernel, residual, BF16 grouping statistics,
NaN outputs, with their crosses), ``cg_bclass`` (BF16 value classes read) and ``cg_seg``
(activation-table segments used per output format), ``cg_fp8`` (format pair, operand
type and output format of every command with FP8 operands or an FP8 output, crossed),
``cg_fp8_val`` (value classes of the FP8 activations and weights multiplied and of the
FP8 outputs written) and ``cg_fp8_grp`` (FP8 group sizes, same-row neighbours).
``ri_err_cov`` holds ``cg_err``
(class, source, policy and status of every error a test checked, class crossed with
status) and ``cg_race`` (the race and its cycle offset, sampled only when the race
test's probe confirmed the alignment). The test plan names the points per feature. Read
them from a ``--coverage-user`` build with ``verilator_coverage``.

Error-path and feature tests
----------------------------

The error-path tests (``dv/tests/err/tests.list``, classes ``ri_test_err_*``) build on
``ri_test_err_base``: helpers to read and check the first-error capture (class, source,
address, detail bits under a mask), to check a written record against status and class,
to arm a single-shot injection and check that it was applied (``INJ_CTRL.ARM`` cleared),
to hand the policy and limits to the model with the registers (``set_policy``,
``set_limits``), to compare the capture and IRQ_STATUS with the model's prediction
(``check_log``, ``check_irq_status``),
to plant a corrupted scratchpad word, to corrupt a weight image before its load, and to
poll ``RING_CONS`` and ``STATUS``. Each checked error is sampled into ``cg_err``. The
feature tests (``ri_test_feat_layer``, ``_act``, ``_pool``, ``_poison``,
``ri_test_bf16_race``, ``ri_test_perf_bf16``) run BF16 and INT8 layers, output formats,
activations, residual, pooling and poison end to end against the model. The test plan
lists every test with what it checks.

The random regression (``dv/tests/rand/tests.list``, ``ri_test_rand`` on
``ri_test_rand_err``) runs one shuffled list of steps per seed, each a batch of
descriptors behind one doorbell run to its last record: every kind of step once (each
resident layer shape once, pool three times, policy aborts four times; DMA, band
streaming, watchdogs and HUNG twice), then ``+STEPS=<n>`` kinds drawn at random; a reset
or fatal step is never first or last. The kinds: resident compute layers, pool commands,
random 3-D DMA batches, band-streaming layers, descriptor and descriptor-fetch errors,
read errors on loads, a weight-format error, a single-shot FIFO parity injection, a
fatal parity error and reset under traffic (the last two recovered by reset), write bus
errors (store B and record B), ``ERR_POLICY`` aborts, software abort (during a compute
command, during a DMA load under a slow bus, while idle), response watchdogs (a load
burst, store B, descriptor fetch or record B withheld for twice ``WDOG_RD``/``WDOG_WR``
of 1000 cycles, under the run's bus profile with latencies cut to 120 cycles), HUNG (a
load burst or descriptor fetch withheld for good, ``DRAIN_LIMIT`` equal to the watchdog;
the response is released, the run judged and the block reset) and SECDED injection into
the scratchpad (``CE_THRESH`` words with one flipped bit, 1 or 2, and one with two) and
the accumulator (one, then two flipped bits in word 0). Operand type, output format,
activation, residual and sparsity of a compute layer, and the variant of each error step
(policy class, withheld response, HUNG point, store B response), take the value used
least so far. The test hands the model the stimulus only (fault rules, ``set_policy``,
``set_limits``, ``sw_abort``, ``inject_spm``, ``inject_acc``; the FIFO parity outcome
from ``ri_fifo_par``) and compares with its prediction the memory, records and ring
order (scoreboard, before each reset and at the end), and after each error batch the
first-error capture, IRQ_STATUS, CE_SPM, CE_ACC and the interrupt lines. At the end it
prints the count of every kind, feature value, variant and piece of evidence it names
(records by status and class as written, captures and counters as read, probe pulses)
and fails on any zero. A record write answered with an error may or may not be applied;
the model leaves the bytes of the slot's earlier record (the ring wraps) as expected, so
the test drops them (``stale_slot``). It does not run commands with ``wait_prev = 0``
overlapping (every step waits for its batch).

Python cross-check
------------------

``ri_tb_model`` runs random small INT8 and BF16 layers of every mode and sparsity
pattern through the model alone (no DUT, seconds). It checks the BBCSR encoder against
the decoder, the format checks on fourteen corrupted images and the descriptor check
codes on fourteen broken descriptors against the decoder and command processor
chapters, the INT8 and BF16 grouping rules against their definitions, the binary32 and
BF16 operations, requantization, output paths and pooling against hand-computed cases,
and the binary32 operations against the C reference of the floating-point cell bench on
random operands (including subnormal, infinite, NaN, huge and nearly cancelling values);
it runs every feature once and dumps each layer (input, weights, accumulators; BF16
layers also f2bf of each accumulator and the BF16 output). ``dv/py/xcheck.py`` rebuilds
each INT8 layer as an ONNX ``ConvInteger`` (grouped for depthwise) or ``MatMulInteger``
graph, runs onnxruntime and compares every INT32 accumulator exactly. Each BF16 layer is
recomputed from the numerics chapter, independently of the model's grouping, with numpy
float32 arithmetic and ml-dtypes bfloat16 conversions (flush to zero emulated, NaN
matches NaN); accumulators, f2bf and BF16 outputs are compared bit for bit. INT4 layers
(``+Q_LAYERS``, W4A8 and W4A16 alternately, every scale kind and group size, some with
stored zero nibbles; QLAYER records with the input, the nibbles, every channel's scales
per group, the binary32 sums, the FP32 bias and scale and the BF16 output) are
recomputed from the numerics chapter with numpy, per output channel and group in K
order: the W4A8 partial as an INT32 sum, the W4A16 partial by the float32 quad sums in
tile-column order, presence from the stored elements, ``t`` as the float64 product (exact
for both partial types) rounded once to 24 bits with the flush and overflow rules, and
the float32 running sum; sums and BF16 outputs are compared bit for bit. Before that
``ri_tb_model`` checks ``smul`` on twenty hand-computed cases and, for partials below
2^24 (exact in binary32), on random operands against the C reference's ``fmul``, the
INT4 descriptor checks and reserved fields on seventeen broken descriptors, the nibble
packing and INT4 VAL_BYTES on a hand-made image, the value byte count of every random
INT4 image against the matrix, scale-record poison on two matrix multiplies (W4A8 and
W4A16; the records of a block row with stored weights poison every output of its
channels, those of a block row without any poison nothing, checked per 64-bit output
lane), that the outputs of each INT4 layer with normal scales are neither all saturated
nor all zero before residual, zero point and activation (the generators' magnitudes),
and four INT4 band-streaming layers against the resident run of the same operands
(every stored output byte equal). FP8 (``dv/tb/ri_tb_model_fp8.svh``, after every
other layer so the earlier draws stay as they were): the FP8 descriptor rules on every
value of word 0 [15:10] and on hand-made check-order cases, a hand-computed layer whose
quad sums depend on the specified order, sixteen FP8 output-path cases, and random FP8
layers (``+F8_LAYERS``) of every format pair and output format and FP8 outputs of INT8,
BF16 and INT4-weight layers, with records, ``nz_macs`` and the FP8 grouping rule checked;
the FP8-operand layers go to ``+DUMP8`` (FLAYER records: formats, input and weight bytes,
binary32 accumulators, bias and scale, and the output bytes in the three output modes),
and ``dv/py/xcheck_fp8_layers.py`` recomputes them with ml-dtypes ``float8_e4m3fn`` and
``float8_e5m2`` and numpy float32 from the numerics chapter, independently of the model's
grouping, and compares accumulators and output bytes bit for bit. It prints
``N passed, N failed`` and fails when no layer was checked.

Running
-------

``make test`` (``dv/bin/runtests.py``) builds each (top, file list, configuration) once
with ``--binary --timing --assert --x-assign unique --x-initial unique -O2`` and runs
every test of every ``tests.list`` under ``dv`` with ``+verilator+rand+reset+2``, except
the tests that ``dv/regress.list`` names; ``make regress`` (``--suite regress``) runs
those and the extra test lines of that file (more random seeds), outside CI; a release
passes both. ``--filter REGEX`` selects tests, ``--jobs N`` the parallel runs (two builds
at a time, the Vision-inference top level first, each with ``N/2`` compile jobs, at most
4; a build's tests start when it is done), and ``--timeout`` the wall-clock limit of one
run. Compile jobs are also bounded by memory: a build takes no more jobs than
half the memory free when it starts (``MemAvailable``) holds at 3.5 GB per job for a
Vision-inference top-level build and 1.5 GB otherwise, and the top-level builds and the
accumulator bench write their C++ in 16 files so that no single compile needs several
gigabytes. Each build and
each test prints its CPU seconds (the figures of the CI budget below). Tests named
``test:NAME`` in the README's known issues are reported apart. A run that does not end
with ``RESULT: PASS`` fails.
One top-level test by hand, from the repository root::

  verilator --binary --timing --assert -Wno-fatal --x-assign unique \
    --x-initial unique -f dv/tb/tb.f --top-module ri_tb_top -Mdir build/tb_vision -o sim
  build/tb_vision/sim +TEST=layer +MODE=1 +K=3 +SEED=14 +verilator+rand+reset+2

Add ``+define+RI_CONFIG_SENSOR`` for Sensor-hub. ``+AXI_TRACE`` and ``+APB_TRACE`` print
every bus transaction.

Unit testbenches
----------------

The testbenches of ``dv/unit`` check parts of the block on their own (the table lists
six of them), each written from its unit's
chapter with a model of its own (expected values never come from the unit). Each prints
one ``RESULT`` line and has its own ``tests.list``; one build per configuration serves
all its tests.

================== ==========================================================================
folder             checks
================== ==========================================================================
``dv/unit/bsch``   bitmap scheduler, INT8 groups: all 2^16 patterns through the encoder, the
                   grouping rule, every slot's value, row tag and window column, delay-line
                   alignment, the window barrier, flush and reset under traffic, latency
                   and issue rate (``bsch_perf_*``)
``dv/unit/acc``    accumulator buffer, INT8 sums: exact sums against a model for every issue
                   distance to one entry (forwarding), INT32 wrap, ping-pong hand-over,
                   flush, reset under traffic, single and double flips injected into stored
                   words (single shot and every write)
``dv/unit/spm``    scratchpad: random traffic on every port against a reference memory, one
                   grant per bank, starvation bound, fixed priority and promotion,
                   read-modify-write, correct-on-read under traffic, injection, scrubber
``dv/unit/dma``    DMA engine: random 3-D shapes and alignments against a responder that
                   reorders across IDs, interleaves beats and applies backpressure,
                   byte-exact compare, poison per lane, RPOISON and SLVERR/DECERR beats,
                   store SLVERR, AXI rules; read throughput at 200 cycles of latency is
                   printed, not checked (the top-level ``perf_dma_v`` asserts it)
``dv/unit/fp``     floating-point common cells (``ri_fp32_add``, ``ri_fp32_mul``,
                   ``ri_bf16_mul``, ``ri_fp_cvt_i2f``, ``ri_fp_cvt_f2i``,
                   ``ri_fp_cvt_f2bf``), each at several pipeline depths, a new operand pair
                   every cycle from a generator biased to zeros, subnormals, infinities,
                   NaNs, exponent extremes, near-cancellation and rounding ties, against the
                   C reference ``ri_tb_fp_ref.c`` (called through DPI-C; built on the host's
                   double arithmetic, rounded to 24 bits with an unbounded exponent, then
                   flushed below 2^-126)
``dv/unit/common`` common cells: FIFO, handshake CDC, synchronizers, reset synchronizer,
                   register slice, SECDED (every single and random double flips), arbiter
                   fairness, popcount, leading-zero count, RAMs, clock gate
================== ==========================================================================

The scheduler and accumulator benches also drive BF16, INT4 and FP8 groups
(``bsch_bf16_*``, ``bsch_int4_*``, ``bsch_fp8_*``, ``acc_bf16_*``, ``acc_int4_*``,
``acc_fp8_*``): the scheduler bench's model has the BF16 and FP8 grouping rules (FP8:
groups of up to four quads on INT8 slot indices ``8q + 2c``, Sensor-hub halves, segments
of one job allowed to interleave) and checks the FP32 spacing at every issue; the
accumulator bench forms FP8 products with the FP8 cell bench's C reference
(``ri_tb_fp8_ref.c``) and the quad sums with the floating-point bench's. The
post-processor's output-path bench (``dv/unit/vpp``, ``ri_tb_vpp_out``) drives
``ri_vpp_top`` through its ports and compares every INT8, BF16 and FP8 output byte with
the reference model's output-path functions.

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
the flags of ``runtests.py`` (assertions on) plus Verilator line and user coverage and the
exclusions of ``lint/coverage_waivers.vlt``, runs every ``ri_tb_top`` test of ``make test``
(the top-level, feature and error-path tests, the performance tests included; not those
of ``make regress``), merges the
data and reports the RTL lines and branches covered per unit and in total, every
covergroup bin of the test plan (``ri_coverage`` and ``ri_err_cov`` in ``dv/env``) and
every cover property of the RTL with its hit count; the uncovered lines and branch arms
of each file go to ``build/cov/uncovered.txt`` and an annotated copy of the sources to
``build/cov/annotate``. Lines are the lcov lines that ``verilator_coverage`` writes for the
line and branch points (a line counts as hit when any point on it was hit); branches are
Verilator's branch points (if and else arms, case items), each counted once over all
instances and parameterizations; Verilator puts no point on a continuous assignment.

The target fails (exit status 1) when a build or a test fails (tests named in the
README's known issues are reported and left out of the merge, as in ``make test``), when
lines or branches are below 90 %, when a bin of a test-plan covergroup was not hit, when
a coverage file or a section of the merged data cannot be read, and when an exclusion
has no reason or points past the end of its file. A cover property of the RTL that was not
hit is listed but does not fail the target.

Exclusions are the ``coverage_off -file -lines`` lines of ``lint/coverage_waivers.vlt``,
each under a comment that gives its reason; they are applied to the build and again to
the data read by the script. Only code that no simulation of a correct design can reach
is excluded.

One build for two targets: ``make test COVERAGE=1`` builds the two ``ri_tb_top``
configurations with coverage (the other testbenches as usual), writes each top-level
test's data to ``build/cov_test/<configuration>/<test>.dat`` and a manifest with the tests,
their results and a hash of the tree; ``make coverage COVERAGE=1`` then reports from that
data without building or running again, after checking that the manifest is of the
current tree and holds every ``ri_tb_top`` test. ``--report-only`` reports from the
coverage files already in the work folder (analysis; a test without a file counts as
failed). The unit testbenches and the model-only runs are not part of the merge.

Results (``make coverage``'s flow for Sensor-hub alone, ``coverage.py --configs sensor``,
on this tree; 140 tests, 138 coverage files merged, the two known failures
``err_race_count_s`` and ``spmerr_burst_s`` left out): lines 99.3 % (7,289 of 7,343),
branches 98.0 % (2,366 of 2,414); per unit, lines and branches: acc 98.0 / 92.1, awin
100 / 100, bsch 100 / 100, common 98.4 / 98.0, cp 99.8 / 99.4, dma 99.8 / 99.1, mac
99.3 / 100, ras 98.1 / 99.1, spm 99.7 / 96.8, top 100 / 100, vpp 99.8 / 99.5, wsd 98.4 /
96.8. Seven test-plan bins are not hit at Sensor-hub: ``cg_feat.cp_bf_pairs.some``,
``cg_layer.cp_pixels.big`` and ``cg_layer.x_mode_sp.dw_x_s[4]`` (layers that only the
Vision-inference tests run), ``cg_gend.cp_gend.back_to_back`` with its crosses
``back_to_back_x_int4_a8`` and ``back_to_back_x_int4_a16`` (Sensor-hub cannot produce it,
test plan; at Vision-inference its test ``int4_b2b_v`` does not provoke it, README known
issues) and ``cg_gend.x_gend_type.fold_absent_x_int4_a8``. The figure merged over both
configurations is not known for this tree: the Vision-inference coverage build was
stopped each time it ran (memory taken by other builds on the machine), so the
target's result over both configurations, and the Vision-inference bins above, were not
measured.

Continuous integration
----------------------

``.ci/run`` installs the Python packages the tests import and runs the requirements' six
targets in this order, with one coverage build of each configuration serving both
``make test`` and ``make coverage``::

  make lint; make test COVERAGE=1; make elab; make coverage COVERAGE=1; make formal;
  make mutants

and prints each target's duration and the total at the end (it stops at the first target
that fails). ``RI_CI_TARGETS="lint test elab formal" .ci/run`` runs the first stage's
command, ``make lint test elab formal``, without coverage. ``make lint`` includes the
mutant table check, so an RTL change that removes a mutant row's line fails at once.

The CI time is planned in core-minutes, as it must pass inside two hours on a two-core
machine with 24 GB and aims at half an hour on eight cores: ``JOBS`` and ``NUM`` follow
the cores, and compile jobs the free memory (Running, above). What ``make test`` leaves
to ``make regress`` is listed by name in ``dv/regress.list``; every test of the test lists
runs in one of the two. The measured durations are in the README (Measured results).

Mutation testing
----------------

``make mutants`` (``dv/bin/mutants.py``) checks that the tests catch planted faults.
``dv/mutants/mutants.txt`` is a table of 30 deliberate test bugs: one-line RTL faults that
the runner plants in copies of the repository under ``build/mutants``, never in the
product; none of them is a switch or option of the RTL. Each row gives the file, the old
line, its replacement, the class (control or data), the configuration, the test that
must catch it and, for a waived or equivalent row, the reason or the proof. Rows are kept
by text, not by line number: the old line is found trimmed, with runs of blanks taken as
one, and must occur exactly once in its file. A row whose old line is gone (the RTL
changed) stops the run before any build with the row named; ``make lint`` runs the same
check (``mutants.py --check``), so such a change fails at once and the row is redrawn.

Drawing the lines. The table header gives the procedure in full. The candidates
(``python3 dv/bin/mutants.py --candidates``) are the logic lines of ``rtl/<unit>/*.sv``
and ``rtl/common/*.sv``: no comment, declaration, port list, instance connection,
assertion section, generate condition or reset template, and only lines whose trimmed
text occurs once in their file (3,663 lines on the drawn commit). They were drawn once::

  python3 dv/bin/mutants.py --candidates | shuf -n 200 --random-source=<(openssl enc \
    -aes-256-ctr -pass pass:rialto-mutants -nosalt -pbkdf2 </dev/zero 2>/dev/null)

taken in drawn order, classified, and kept while their class had fewer than 15 rows: 15
control lines (FSM next state, handshakes, counters, enables, select logic, checks) and
15 data lines (arithmetic, datapath values, bit selects and widths, reported fields),
from positions 1 to 48 of the draw. Each line got one fault: a condition inversion, an
operator swap, a constant change or an off-by-one. A row runs in Sensor-hub unless its
line is built only at Vision-inference (two rows, both on the Vision-inference BF16
scheduler path); the common-cell and floating-point benches take their parameters from the bench.
A row whose old text no longer exists after a change is drawn again by the same commands
on the new tree: ``python3 dv/bin/mutants.py --redraw [N]`` runs them and prints the first
N drawn lines in order, with the commit, the candidate count and the lines that are rows
already; the first drawn line of the replaced row's class that is not a row yet is taken,
and the commit and draw position go into the table header and the row's note. After the
band-streaming changes of the command processor one row was replaced this way (M02 by
M31). After the second merge of the units six rows were replaced (4,371 candidates on
that commit): in table order, each took the first unused drawn line of its class, so M05,
M06, M09 and M13 (control) became M32, M33, M34 and M36 (positions 1, 2, 4 and 6) and M12
and M29 (data) became M35 and M37 (positions 3 and 5); no drawn line was skipped.

Running. The rows whose tests share a testbench and configuration are planted together
in one copy, each as a run-time select of the smallest expression around its change (the
tokens that differ between the old and the new line, widened to the nearest brackets,
assignment, ``;``, ``,``, ``?`` or ``:``, so that the select keeps the parse of the new
line): ``((ri_mut_pkg::sel == N) ? (new) : (old))``, with ``N`` the row number and
``ri_mut_pkg`` (written into the copy, compiled first) reading ``+RI_MUTANT=N``. Each copy
is built once with the Verilator flags of ``runtests.py`` (``NUM=`` builds at a time);
then every named test runs on it with no mutant selected, and every row's test with its
mutant selected, ``JOBS`` runs at a time. The run-time select is the same fault as the
row's new text for every row of the table (checked by reading the 30 selects it forms).
``--only REGEX`` selects rows.

What counts. A test that fails with no mutant selected makes its rows errors. A mutant is
killed only when the test fails by its own checks (scoreboard, assertions, cycle
watchdog: no final ``RESULT: PASS``, with a clean exit of the simulator or a reported
``$fatal`` or ``$error``). A build error, a crash or a wall-clock time-out is an error,
never a kill. An error, an unwaived survivor or more than two waived rows fail the
target. A row marked equivalent names an eqy script (``dv/mutants/<id>.eqy``), run on a
copy with the new text planted against the unmutated RTL (``gold_rtl``); it must pass.

Choice of tests. Each row first named an existing test that exercises its line; of the
30 rows of the first draw, 21 were killed by it, and the six rows of the second redraw
(M32 to M37) were each killed by the first test they named. The 9 survivors were run against one other existing test,
which killed two (``dense_int8_s``: a column-read handshake and a column word count of
the weight decoder). The others got new tests, or a waiver where no test can see the
fault:

* ``err_fatal_dq_s``: a descriptor-queue parity error (fatal) while a long DMA load
  runs; nothing is issued afterwards, the load gets no record;
* ``err_rmw_ue_long_s``: a load whose first scratchpad write is partial over a sub-word
  with an uncorrectable error completes POISONED with class SPM_UE (written for M06, a row
  the second redraw removed; the test stays in its test list);
* ``err_desc_s``: a 3-D load and store ending exactly at the end of the scratchpad are
  executed, one row further is rejected, and each DMA descriptor check reports the
  ``err_info`` of the command-processor chapter (two rows);
* ``err_fifo_data_s`` for the residual word buffers of the post-processor (M08): while
  FIFO ID 11 covered both the parameter FIFO and those buffers, the fault only moved a
  single-shot injection from one storage to the other and was waived (``err_fifo_res_s``
  and ``bf16_special_pwl_s`` killed nothing); with the buffers on FIFO ID 17 of their own,
  the fault keeps every ID 17 injection from being applied;
* ``bf16_special_pwl_s2`` (``dv/tests/cov``: ``bf16_special_pwl_s`` with seed 223) for the
  NaN bypass of the activation table (M18), waived before as equivalent. It is not: the
  fault leaves one stage of the NaN flag unloaded, that flag keeps its power-up value, and
  a lane that starts at 1 outputs y instead of the table result. Seed 222 started every
  lane at 0; seeds 223 to 227 all kill it;
* waived, one row until the second redraw: the reset value of the pooling reader's row
  counter (M09: never read, as every path to the state that uses it loads it first). An
  eqy script, ``dv/mutants/M09.eqy``, was set up and run and did not prove it: eqy
  compares the next-state logic of matched registers from any state, where the two reset
  values differ. The redraw removed M09 and its waiver with it; no row is waived now.

``err_rmw_ue_s``, the same partial write as a load's only write, fails on the design:
the uncorrectable read half is reported after the load's record was taken, so the load
completes OK (README, known issues).

Results (``make mutants``, eight-core machine shared with other builds). Before the merge
of the units' band-streaming changes: 30 mutants, 27 killed, 0 survived, 0 equivalent,
3 waived, 0 errors, 24.7 minutes (one build per row). On the merged tree: 30 mutants, 27
killed, 0 survived, 0 equivalent, 3 waived, 0 errors, 26.7 minutes (one build per row).
With one build per testbench and configuration (this runner), on the tree with the new
FIFO IDs, in two runs (unit, formal and floating-point rows; top-level Sensor-hub and
floating-point rows): 30 mutants, 27 killed, 0 survived, 0 equivalent, 2 waived (M09,
M18), 1 error (M08: ``err_fifo_data_s`` fails with no mutant selected on this tree, whose
FIFO IDs were renumbered ahead of the units); every other named test passed with no mutant
selected. The top-level run took 5.9 minutes (its Sensor-hub build 3.7 minutes); the unit
run took 35.5 minutes on a machine at a load of 20 to 25 (its builds 4 to 35 minutes
each there). M18 was then run on the same build against ``bf16_special_pwl_s2`` (the
runner's command with ``+RI_MUTANT=18``): killed, and the test passes with no mutant
selected; its row now names that test, leaving one waived row. ``--textual`` (the
runner's former mode with one copy and build per row and the new text planted literally,
since removed) was not run.

On the tree of the second merge, the six redrawn rows and M08 (``mutants.py --only
'^M(08|3[2-7])$'``, one build per testbench and configuration, three builds): 7 mutants,
7 killed, 0 survived, 0 equivalent, 0 waived, 0 errors, 5.2 minutes (the Sensor-hub
top-level build 4.0 minutes); every named test passed with no mutant selected. M08 was
killed by ``err_fifo_data_s`` (the ID 17 single-shot injection stays armed). The whole table
on that tree (``make mutants JOBS=4 NUM=2``, eight-core machine at a load of 11 to 23 from
other builds): 30 mutants, 30 killed, 0 survived, 0 equivalent, 0 waived, 0 errors, 16.9
minutes (its eight builds, two at a time, all done 16.1 minutes after the start); every named test passed
with no mutant selected. ``--textual`` was run for M34 alone: killed, with the same
failure as its run-time select.

On this tree (``mutants.py --jobs 3 --build-par 2``, the command of ``make mutants``
without its ``nice``, in three runs on the eight-core machine, loaded by other builds, at a load of 9 to 16
with other builds beside): the 13 rows of the unit, floating-point and formal-harness
benches (``--only`` those rows; six builds), 10 killed and 3 errors (M07, M19, M23: the
accumulator bench's build was stopped by the machine's memory limit); those three again
(``--only '^(M07|M19|M23)$'``, the bench now built in 16 C++ files), 3 killed; the 17
top-level Sensor-hub rows (one build), 17 killed. In all: 30 mutants, 30 killed, 0
survived, 0 equivalent, 0 waived, 0 errors; every named test passed with no mutant
selected; 7.3, 6.5 and 11.8 minutes, 7.7, 6.2 and 11.6 core-minutes (the top-level
build 9.8 minutes of them at one compile job).
