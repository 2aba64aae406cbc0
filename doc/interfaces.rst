Unit interfaces
===============

This chapter lists every transfer between the units of ``ri_npu_top``: the structs of
``ri_pkg`` with their producer, consumer and handshake, the scratchpad requester ports,
and the fixed-latency signals of the compute pipeline. Memory formats (descriptors,
completion record, weight-image words, parameter records) are defined bit by bit in the
data formats chapter and only placed here. Widths that depend on the configuration come
from ``ri_cfg_pkg``: ``S = NUM_SLOTS`` (32 / 4), ``L = NUM_LANES`` (16 / 4),
``WB = WORD_BITS`` (256 / 64), ``NBY = WB/8``, ``NSUB = WB/64``, ``WA`` scratchpad word
address bits (15 / 12), ``KW`` window column bits (6 / 4), ``EW`` accumulator entry bits
(7 / 5), ``TPC = WSD_TPC`` (4 / 2). Values are Vision-inference / Sensor-hub.

Unit boundaries
---------------

No combinational path runs from an input of a unit to an output of that unit, so none
chains across units at the top level, with one exception: the scratchpad's
``o_req_ready`` is combinational from the valid bits and addresses of the same cycle's
requests (bank arbitration in the request cycle, Scratchpad requester ports below); every
requester registers what it derives from it. ``make synth`` reports the input-to-output
paths of every unit netlist and fails on one that its list of allowed paths (``syn/``, one
reason per line) does not name.

Handshake kinds
---------------

valid/ready
  A transfer happens in a cycle with valid and ready both high. Valid does not depend on
  ready; the payload stays unchanged while valid is high and ready low. Exceptions are
  named per interface (withdrawal on abort, fatal error or flush).
level
  A registered signal, meaningful in every cycle (or while its qualifying valid is high).
pulse
  High for one cycle per event, from a register.
fixed latency
  A response ``N`` cycles after its request, without backpressure; the requester has
  reserved room for it before issuing the request.

Structs between units
---------------------

=========== ========================== ========================== ========================
struct      producer                   consumer                   handshake
=========== ========================== ========================== ========================
csr_t       ri_ras_top (register file) cp, dma, spm, acc          level
csr_pulse_t ri_ras_top                 cp                         pulse per field
cp_sts_t    ri_cp_top                  ri_ras_top                 level
cp_evt_t    ri_cp_top                  ri_ras_top                 pulse per field
err_evt_t   every unit (``ERRI_*``)    cp and ri_ras_top          pulse (``valid``)
dma_task_t  cp                         dma (load, store port)     valid/ready per port
dma_done_t  dma                        cp                         pulse per port
layer_t     cp (ri_cp_exec)            wsd, bsch, awin, nest;     level, ``o_layer_valid``
                                       vpp (``o_vpp_layer``)      (vpp: changes only while
                                                                  the vpp is idle)
win_fill_t  cp (ri_cp_nest)            awin                       valid/ready
wsd_job_t   cp (ri_cp_nest)            wsd                        valid/ready
vpp_job_t   cp (ri_cp_nest)            vpp                        valid/ready
tile_t      wsd                        bsch                       bundle, valid/ready
wsc_t       wsd                        bsch                       valid/ready (INT4)
grp_t       bsch                       awin (t0), acc (t0+4)      fixed latency
=========== ========================== ========================== ========================

Besides the structs, three levels cross units for the command processor's records and
command overlap (dataflow chapter, Command overlap):

* spm to cp, ``o_wr_pend [SPM_PORTS]`` (from registers): per port, a granted write may
  still raise an SPM_UE report (its read-modify-write in flight, its report queued or on
  ``o_err``); high from the cycle after the grant to the cycle the report is on
  ``o_err``. The command processor treats its DMA and post-processor write ports as busy
  for the record while their bit is high (scratchpad chapter). A write with a partial
  sub-word can thus raise an uncorrectable-error report after it was accepted.
* acc to cp, ``o_upd_idle``: no group in the accumulator's update path; and
  ``o_err_drain``: the accumulator's ``o_err`` comes from the drain path.

Units own private structs as well (``ri_cp_pkg::dq_entry_t`` and ``cp_cmd_t``, the
register access ``ri_ras_pkg::ras_req_t``/``ras_rsp_t`` across the clock-domain
crossing, and the unit packages of dma, wsd, bsch, awin); they do not cross a unit
boundary.

csr_t (register file to core, levels)
  Driven straight from the register flops; a field changes in the cycle after the write
  executes in the core domain.

  ================== ==================== ===========================================
  field              register             used by
  ================== ==================== ===========================================
  enable             CTRL.ENABLE          cp (fetch, dispatch), ras (cycle counter)
  stop_on_error      CTRL.STOP_ON_ERR     cp
  ring_base [39:0]   RING_BASE_LO/HI      cp (bits [5:0] zero)
  ring_log2 [3:0]    RING_SIZE            cp (fetch and completion slot)
  ring_prod [15:0]   RING_PROD            cp
  cpl_base [39:0]    CPL_BASE_LO/HI       cp (bits [4:0] zero)
  err_policy [4:0]   ERR_POLICY           cp
  wdog_rd/wr_limit   WDOG_RD, WDOG_WR     dma
  drain_limit        DRAIN_LIMIT          dma, cp
  scrub_en           SCRUB_CTRL           spm
  scrub_interval     SCRUB_INTV           spm
  starve_limit [7:0] STARVE_LIMIT         spm
  ce_threshold       CE_THRESH            ras (error log)
  inj_target [3:0]   INJ_CTRL[3:0]        cp (INJ_DQ), dma (INJ_RDATA), spm (INJ_SPM),
                                          acc (INJ_ACC), and for INJ_FIFO cp, dma,
                                          wsd, awin, bsch, acc and vpp; each checks
                                          the target
  inj_every, inj_arm INJ_CTRL[5:4]        the same units
  inj_mask [72:0]    INJ_MASK_LO/HI/X     the same units
  ================== ==================== ===========================================

csr_pulse_t (register file to core, pulses)
  ``resume`` (CTRL.RESUME), ``sw_abort`` (CTRL.SW_ABORT), ``doorbell`` (a RING_PROD
  write), ``err_clear`` (ERR_CLEAR.CAPTURE); one cycle, the cycle after the write
  executes. The command processor uses ``resume`` and ``sw_abort``; it fetches from the
  ``ring_prod`` level, so ``doorbell`` and ``err_clear`` have no consumer in this
  release.

cp_sts_t (command processor to register file, levels)
  ``busy`` (dispatch to record hand-over), ``stopped``, ``fatal``, ``cons_index
  [15:0]`` (advances by at most one per cycle, after each record's B response),
  ``dq_count [7:0]``, ``cur_tag [15:0]`` (last dispatched command), and the band
  barrier waits ``bar_load``, ``bar_in``, ``bar_out``, ``bar_store`` (high in each
  cycle a stage waits; dataflow chapter, Band streaming). STATUS and RING_CONS read
  them; PERF_BUSY, PERF_CMDS and the four PERF_BAR_* counters count from them.

cp_evt_t (command processor to register file, pulses)
  ``done``: a record with ``irq_en`` was written (B received); ``cmd_err``: a record
  with status ABORTED was written; ``fatal``: first cycle of a fatal error;
  ``inj_done``: a single-shot descriptor queue injection was applied. The pulses are
  registered: each comes one cycle after the event.

o_inj_done (units to register file, pulses)
  dma, spm, acc, wsd, awin, bsch and vpp pulse ``o_inj_done``, and cp its
  ``cp_evt_t.inj_done`` (descriptor queue and its job FIFOs), when a single-shot
  injection of theirs was applied (INJ_FIFO: the FIFO whose ID is ``inj_mask[3:0]``; IDs
  per unit in the errors chapter). ``o_err_lost`` of the DMA engine pulses when it had to
  drop an error report; the register file records it (``ERR_FIRST0`` LOST). Both reach
  the register file as vectors indexed like ``err_evt_t`` (``ERRI_*``).

err_evt_t (one per unit, pulse)
  ``valid``, ``cls [3:0]`` (err_class_e), ``src [3:0]`` (err_src_e), ``addr [39:0]``,
  ``info [31:0]``; contents per class in the errors chapter. Array index ``ERRI_DMA`` 0,
  ``ERRI_WSD`` 1, ``ERRI_SPM`` 2, ``ERRI_ACC`` 3, ``ERRI_VPP`` 4, ``ERRI_AWIN`` 5,
  ``ERRI_BSCH`` 6, ``ERRI_CP`` 7; the command processor drives index 7 and reads the
  others (registered once), the error log reads all eight.

dma_task_t (command processor to DMA, valid/ready, two ports)
  ``dir`` (0 load, 1 store), ``ext_addr [39:0]``, ``spm_addr [19:0]`` (bytes),
  ``row_bytes``, ``rows``, ``planes`` (16 bits each, >= 1), ``ext_row_stride``,
  ``ext_plane_stride`` (32 bits), ``spm_row_stride``, ``spm_plane_stride`` (20 bits):
  the DMA descriptor's fields. The DMA engine has a load task port
  (``i_ld_task_valid``, ``o_ld_task_ready``, ``i_ld_task``) and a store task port
  (``i_st_task_*``); a task's ``dir`` matches its port. One load task and one store task
  may run at the same time (band streaming); a DMA command uses the port of its
  direction. A port is ready only with no task of its own active and no abort (its
  ready uses the registered abort, so no input reaches it combinationally); the command
  processor never offers a task while it holds the abort, and withdraws an offer when
  an abort or a fatal error occurs before it is taken.

dma_done_t (DMA to command processor, with the port's done pulse)
  ``o_ld_done`` with ``o_ld_result`` and ``o_st_done`` with ``o_st_result``:
  ``err_cls [3:0]`` and ``err_addr [39:0]`` of the task's first error (ERR_NONE when
  none), ``poison_count [31:0]`` poisoned 64-bit lanes written. One pulse per accepted
  task: a load after its last scratchpad write was accepted, a store after its last B
  response, an aborted task after its drain; the two ports may pulse in the same cycle.
  ``o_idle`` (level) is high with no task on either port and no load or store burst
  outstanding; ``o_hung`` (level, sticky) reports a drain beyond ``drain_limit``. The
  command processor holds ``o_dma_abort`` (level) until ``o_idle``; the abort drains
  both ports.

layer_t (command processor to compute units, level)
  Loaded at the dispatch of a compute command and unchanged until the next one; known
  from reset. ``o_layer_valid`` is high from the cycle after the nest starts until the
  command's work is done or drained (record hand-over); jobs are only offered while it
  is high.

  ========================================= ============================================
  fields                                    meaning
  ========================================= ============================================
  mode, dtype, out_fmt, act, residual_en,   descriptor word 1 (data formats chapter)
  kh, kw, stride, dil, pad_top, pad_left
  is_pool                                   opcode was pool
  pad_value, in_base, in_h, in_w, in_c,     descriptor words 2..15, same widths
  in_pix_pitch, in_row_pitch, out_base,
  out_h, out_w, out_c, out_pix_pitch,
  out_row_pitch, wt_tiles, wt_val_bytes,
  param_base, res_base
  wt_int4, gsel, scale_base, scale_pitch    INT4 weights: word 1 ``wt_int4``, ``wt_gsel``
                                            (2 bits), ``256*scale_base`` (bytes),
                                            ``scale_pitch``
  ks_cols                                   tile columns per K-slice (dataflow chapter,
                                            Loop nest); units take it from here
  fp_acc                                    binary32 accumulators (BF16 operands or INT4)
  cp                                        ``in_c`` rounded up to a multiple of 4
  br_total, kc_total                        ``ceil(out_c/4)``; ``kh*kw*cp/4``
  wt_ptr_base, wt_hdr_base, wt_col_base,    the four array bases of the weight image
  wt_val_base                               (data formats chapter)
  ========================================= ============================================

win_fill_t (loop nest to activation window, valid/ready)
  ``in_base [19:0]`` the address of input pixel (0, 0) for this fill (the descriptor's
  ``in_base``, or the band's base when streaming: dataflow chapter, Band streaming),
  ``buf_id``, ``oy0``, ``ox0`` (16 bits) first pixel, ``npix [4:0]`` 1..L, ``ky0``,
  ``kx0`` (3 bits) and ``ci0 [15:0]`` the slice's first K element. One per (pixel
  group, K-slice). Source: a 2-entry parity FIFO; the window queues two more.

wsd_job_t (loop nest to weight stream decoder, valid/ready)
  ``cmd_first`` (the command's first job: the decoder reloads its block-row base table),
  ``pg_first``, ``pg_last``, ``kc0 [15:0]`` first tile column of the slice,
  ``br_base [15:0]`` block row of pass entry 0, ``br_lo``, ``br_hi`` (8 bits) entries
  streamed, ``br_cnt [7:0]`` entries of the pass, ``buf_id``, ``bank``, and with INT4
  weights ``gend`` (the K-slice ends its weight group) and ``grp [15:0]`` (its group
  index). One per (pixel group, K-slice). A ``pg_first`` job is offered only when the bank barrier allows it
  (dataflow chapter, Barriers).

vpp_job_t (loop nest to post-processor, valid/ready)
  ``out_base [19:0]`` the address of output pixel (0, 0) for this job (``out_base``, or
  the band's base), ``bank``, ``oy0``, ``ox0``, ``npix [4:0]``, ``nent [7:0]`` entries of the pass,
  ``ch0 [15:0]`` first output channel, ``pool``. One per (pass, pixel group). With
  ``pool`` set (pool command) the job's values come from the post-processor's pooling
  reader for channels ``ch0 .. ch0 + 4*nent - 1`` and pixels of the group; ``bank`` is
  unused and no bank is drained or released. The post-processor
  pulses ``o_job_done`` after the job's last output write was accepted; the nest counts
  these pulses for the bank barrier and the end of the command.

  The three job outputs offer nothing in the cycle of ``o_flush``, and a flush empties
  their FIFOs: a flush is the only withdrawal.

tile_t (weight stream decoder to bitmap scheduler, bundle)
  ``pattern [15:0]``, ``count [4:0]`` (0 only for a null tile that carries markers),
  ``tcol [3:0]`` column relative to ``kc0``, ``entry [7:0]``, ``seg_last``,
  ``gend`` (INT4: with ``seg_last``, the segment ends a weight group),
  ``job_last``, ``pg_last``, ``buf_id``, ``bank``, ``poison [16]`` (``poison[j]`` the poison of
  ``vals[j]``: a byte of the value came from a poisoned 64-bit sub-word; zero beyond
  ``count``; all 16 set when the tile failed a data-field parity check), ``vals [16][16]``
  (``j``-th non-zero in bitmap order; INT8 in bits [7:0], INT4 in bits [3:0]). A bundle is ``TPC`` tiles
  with a prefix-valid mask ``o_tile_valid``; ``i_tile_ready`` takes every valid tile of
  the bundle. The offer is always the oldest tiles and may grow while not taken.

wsc_t (weight stream decoder to bitmap scheduler, INT4, valid/ready)
  ``poison``, ``entry [7:0]``, ``scale [4][16]``: the scale record of one tile with
  ``seg_last && gend``, one record per such tile and in tile order; the decoder offers it
  no later than the bundle holding that tile, and the scheduler takes it when it closes
  the segment (``o_wsc_valid``, ``o_wsc``, ``i_wsc_ready``). Source: the decoder's
  scale-record queue (parity, FIFO ID 29).

grp_t (bitmap scheduler to window and accumulator, fixed latency)
  ``buf_id``, ``bank``, ``entry [7:0]``, ``job_last``, ``pg_last``, ``dtype``,
  ``marker`` (no valid slot), ``bpos [1:0]`` and ``qlast`` (Sensor-hub BF16: column
  position of the cycle's product and last product of its quad; Sensor-hub FP8: ``2h`` for
  half ``h`` and the quad's last half; zero otherwise), with INT4 weights ``int4``,
  ``gend``, ``sc_poison`` and ``scale [4][16]`` (dataflow chapter, Weight groups), and
  with FP8 operands ``fp8``, ``act_e5m2`` and ``wt_e5m2`` (``dtype`` is ``DT_INT8``;
  dataflow chapter, Slot grouping (FP8)). Issued
  at ``t0`` with the window selects, and again at ``t0 + AWIN_SEL_LAT + MAC_LAT`` with
  the row tags (below).

Compute pipeline signals
------------------------

From the issue cycle ``t0`` nothing stalls; there is no ready (dataflow chapter,
Pipeline timing). ``AWIN_SEL_LAT`` = 1, ``MAC_LAT`` = 3.

====== ============ ========= ====================================================
cycle  producer     consumer  signals
====== ============ ========= ====================================================
t0     bsch         awin      ``o_sel_valid``, ``o_sel_grp`` (grp_t), ``o_sel_kcol [S][KW]``
t0+1   bsch         mac       ``o_mac_valid``, ``o_mac_dtype``, ``o_mac_slot_valid [S]``,
                              ``o_mac_wt [S][16]``, ``o_mac_wpoison [S]``
t0+1   awin         mac       ``o_act_valid``, ``o_act [S][L][8]``, ``o_act_poison [S][L]``
t0+1   cp           mac       ``o_layer.fp8``, ``.act_e5m2``, ``.wt_e5m2`` to ``i_fp8``,
                              ``i_act_e5m2``, ``i_wt_e5m2`` (levels, the layer's)
t0+4   mac          acc       ``o_valid``, ``o_prod [S][L][32]``, ``o_prod_poison [S][L]``
t0+4   bsch         acc       ``o_acc_valid``, ``o_acc_grp`` (grp_t),
                              ``o_acc_slot_valid [S]``, ``o_acc_row [S][2]``
t0     bsch         cp        ``o_nz_slots [7:0]`` valid slots issued (record statistic)
====== ============ ========= ====================================================

BF16 uses the same signals: BF16 slot ``j`` travels on index ``4j`` (``o_act`` on
``4j`` and ``4j+1``), the other indices of the slot are zero, and ``o_prod[4j]`` holds a
binary32 product (dataflow chapter, Slot grouping (BF16)). ``o_mac_dtype`` and
``grp.dtype`` select the mode for the whole group.

FP8 uses them too: FP8 slot ``j`` travels on index ``2j`` (weight byte in
``o_mac_wt[2j][7:0]``, activation byte in ``o_act[2j]``), the odd indices are zero, and
``o_prod[2j]`` holds the exact binary32 product (dataflow chapter, Slot grouping (FP8)).
The MAC array takes the FP8 mode and the two operand formats from the front layer
register (``i_fp8`` with ``DT_INT8`` on ``o_mac_dtype``): the command processor loads a
compute layer only while no group is between the scheduler and the accumulator, so the
register holds the layer of every group in the array; the top level asserts that they
equal each group's own ``grp.fp8``, ``act_e5m2`` and ``wt_e5m2`` at the accumulator
(``a_fp8_mode``). The accumulator takes ``grp.fp8`` from ``o_acc_grp``.

Levels and pulses around it:

* awin to bsch: ``o_win_full [1:0]`` (level): a group of buffer ``b`` issues only while
  bit ``b`` is set; a ``job_last`` group clears it at the select stage.
* acc to vpp: ``o_bank_full [1:0]`` (level); vpp to acc: ``o_bank_release`` (pulse)
  with ``o_bank_release_id``; a released bank is allocated (valid bits clear).
* vpp to acc, drain (fixed latency ``ACC_DRAIN_LAT`` = 3): request ``o_drain_valid``,
  ``o_drain_bank``, ``o_drain_entry [EW]``; response ``i_drain_valid``,
  ``i_drain_data [4][L][32]``, ``i_drain_poison [4][L]``. Only a full bank is drained;
  the post-processor keeps requests in flight plus entries held at two or fewer.
* vpp to cp: ``o_poison_cnt [7:0]`` poisoned sub-words of the write accepted in the
  previous cycle (registered).
* cp to wsd, bsch, awin, acc, vpp: ``o_flush`` (pulse, abort); each unit drops its work
  in that cycle. The MAC array has no flush: for ``AWIN_SEL_LAT + MAC_LAT`` cycles after
  a flush it still delivers the products of dropped groups, and the accumulator ignores
  products that come without group information.
* top to mac, awin, acc, vpp: ``i_test_en`` (level), the clock-gate test enable of the
  units' ``ri_clk_gate`` instances.
* Units to cp: ``o_idle`` (level) with nothing queued or in flight.
* spm and acc to ras: ``o_ce`` (one pulse per counted correction); spm, acc and dma to
  ras: ``o_inj_done`` (pulse per single-shot injection applied).

Command processor AXI clients
-----------------------------

The DMA engine's AXI manager carries two clients of the command processor besides its
own channels. Descriptor fetch (ID ``AXI_ID_FETCH``): ``ar`` valid/ready with
``addr [39:0]`` and ``len`` (one 64-byte descriptor per burst); ``r`` valid/ready with
``data [WB]``, ``poison [NSUB]``, ``resp [1:0]``, ``last``, in request order; the command
processor keeps ``r_ready`` high. Completion record (ID ``AXI_ID_CPL``): ``aw``
valid/ready (``addr``, ``len``), ``w`` valid/ready (``data``, ``strb``, ``last``) offered
together with it, ``b`` valid/ready with ``resp``. One record is in flight at a time.
The DMA engine takes both clients' AR, AW and W through two-entry FIFOs (one cycle of
latency), so no path crosses from the command processor to the AXI ports.

Scratchpad requester ports
--------------------------

``ri_spm_top`` has ``SPM_PORTS`` = 8 ports (``ri_pkg::SPM_P_*``) and an internal
scrubber (``SPM_P_SCRUB`` = 8, requester of every bank arbiter).

===== ========== ========= ====== ======================================== ====
index name       unit      kind   traffic                                  rank
===== ========== ========= ====== ======================================== ====
0     DMA_RD     dma       read   store path reads                         8
1     DMA_WR     dma       write  load path writes (strobes, poison)       7
2     WMETA      wsd       read   pointers, headers                        3
3     WVAL0      wsd       read   values (even fresh words), column words  1
4     WVAL1      wsd       read   values (odd fresh words), column words   2
5     WIN        awin      read   window fill                              4
6     VPP_RD     vpp       read   parameter records, PWL table, residual,  5
                                  pooling input
7     VPP_WR     vpp       write  output words (one contiguous strobe      6
                                  range, poison)
8     SCRUB      spm       read   scrubber, internal                       9
===== ========== ========= ====== ======================================== ====

Rank is the bank arbiter's fixed priority (1 highest); a requester waiting
``STARVE_LIMIT`` cycles is promoted above every unpromoted one (scratchpad chapter).

Signals per port: request ``i_req_valid``, ``o_req_ready``, ``i_req_we`` (tied per
port), ``i_req_addr [WA]`` word address, ``i_req_wdata [WB]``, ``i_req_wstrb [NBY]``,
``i_req_wpoison [NSUB]``; response ``o_rsp_valid``, ``o_rsp_rdata [WB]``,
``o_rsp_poison [NSUB]``. Read-only ports tie the write fields to zero.

Rules:

* ``o_req_ready`` is combinational from the same cycle's ``i_req_valid`` and
  ``i_req_addr`` (bank arbitration in the request cycle); the write flag, the strobes and
  the register fields reach it only through the scratchpad's registers. While a bank's
  error queue lacks room, the bank grants only a write with no partly set byte lane that
  has waited since the previous cycle (its read decode registered), so any other request
  waits until the queue has room. ``i_req_valid`` must not depend on ``o_req_ready``, and
  a request stays unchanged until accepted; a held request is accepted within
  ``STARVE_LIMIT + 35`` cycles (not counting the cycles it waits for error-queue room). A
  new ``STARVE_LIMIT`` is in force one core cycle after it reaches the scratchpad.
* A read accepted in cycle ``t`` responds in ``t + SPM_RD_LAT`` (3), with no
  backpressure: the requester reserves room before it requests. Responses of a port
  are therefore in request order. ``o_rsp_poison`` is the stored poison of each
  sub-word, or 1 where the sub-word was uncorrectable; the data is corrected.
* Writes have no response. A write is performed in order with every other access to its
  bank: a read of the same word accepted after the write returns the written bytes (a
  partial sub-word keeps the bank unavailable until its merge write). Hence a producer
  knows its write is visible once it is accepted; the DMA task and the post-processor
  job report done only after their last write was accepted.
* There is no order between ports beyond that: a consumer reads data written by
  another unit only after the command order or a barrier says it is complete.
* Correct-on-read and scrub write-backs never overwrite data written after their read.
* WVAL0 and WVAL1 form the two-word value path of the weight decoder: fresh value word
  ``i`` of a bundle goes to port ``i mod 2`` (a word continued from the previous bundle
  is not read again); column-index words use a value port in cycles the values leave it
  idle; each port keeps its own order.
