// ri_ref_model: transaction-level reference model. It owns a copy of external memory and a
// scratchpad image; doorbell() executes every descriptor from the consumer index up to the new
// producer index, in order, as the command processor must: DMA copies, compute layers (loop nest,
// slot grouping, INT32 accumulation, requantization; INT4 weights with per-group scales: group
// partials, folds into binary32 sums), band streaming of compute layers with ext_io
// (band loads, band computes and band stores through the scratchpad buffers) and completion
// records. Outputs: exp_wr (every external byte the block must write, with the command that writes
// it), exp_cpl (completion records in ring order) and the interrupt expectation. Bytes of a
// record's cycles field are "don't care" (checked non-zero only). The model also checks the test
// itself: reading a scratchpad lane that no command wrote is an environment error (the RAMs start
// random, so such a read is not predictable), and so is a command with wait_prev = 0 that reads a
// scratchpad lane an earlier command of its overlap chain writes (formats chapter, Command
// overlap: the model runs commands strictly in order, the block may not, so such stimulus has no
// defined result).
// Errors (errors chapter): the model predicts the record, the error reports with their
// order (elog: first-error capture) and the interrupt events of the bus faults of the
// fault map (read and write responses per beat and per B, RPOISON per lane, withheld
// responses against the watchdog and drain limits, through ri_bus_faults), of the
// ERR_POLICY bits, of a software abort at a given point of a command (sw_abort) or with
// two commands in flight (sw_abort_two), of uncorrectable scratchpad words met by DMA
// stores, window fills, the post-processor's residual reads and read-modify-writes, and of
// the descriptor and format checks. With command overlap the model still runs commands in
// order: the errors chapter (Two commands in flight) gives the in-order result for an
// abort of either command, and the reports of the post-processor belong to the earlier
// command as they do here; the test hands it the cycle-level events it cannot know. A fatal error (HUNG) stops the model as it stops the
// block: the command and the ones after it get no record.
class ri_ref_model;
  cfg_t          cfg;
  ri_sparse_mem  ext;
  ri_err_map     errs;
  byte unsigned  spm[];
  bit            spm_pois[];
  bit            spm_def[];
  // registers
  longint        ring_base;
  longint        cpl_base;
  int            ring_log2;
  int            cons;
  bit            stop_on_err;
  bit            stopped;
  // expected results
  bit [7:0]      exp_wr[longint unsigned];
  int            exp_wr_cmd[longint unsigned];
  bit            exp_wr_pois[longint unsigned];
  bit            exp_dontcare[longint unsigned];
  bit            exp_maybe[longint unsigned];  // may be written with any value, or not at all
  // the bytes of an aborted command: each may be left unwritten, but a byte it writes has
  // this value and poison (nothing written before the abort is undone, errors chapter)
  bit [7:0]      exp_part_v[longint unsigned];
  bit            exp_part_p[longint unsigned];
  int            exp_part_cmd[longint unsigned];
  ri_exp_cpl_s   exp_cpl[$];
  int            n_cmds;
  int            n_irq_done;       // records written with irq_en
  int            n_cmd_err;        // records with status ABORTED
  // cross-check dump
  int            fd_dump;
  longint        dump_max_macs = 200000;
  int            n_dumped;
  int            fd_dump8;         // FP8 layers for the ml-dtypes cross-check (dump_fp8)
  int            n_dumped8;
  // statistics of the last compute command (coverage)
  int            st_groups;
  int            st_split;
  int            st_marker_jobs;
  int            st_tiles;
  int            st_nnz;
  int            st_empty_brows;
  int            st_bf_adj;        // BF16: consecutive groups of a segment sharing a row
  int            st_bf_pairs;      // BF16: groups of two quads
  bit            st_seg_hits[int]; // activation-table segments used by the last command
  bit            st_bclass[int];   // BF16 operand classes read (ri_fp::bclass)
  int            st_nan_out;       // BF16 outputs that are NaN
  int            st_inf_out;       // BF16 outputs that are infinite
  int            st_bands;         // bands of the last compute command (1 resident)
  int            st_halo;          // its halo rows (band streaming)
  int            st_int4_layers;   // INT4 compute commands run
  // FP8 (last compute command): operand classes multiplied (key 8*format + ri_fp8::fclass,
  // format 0 E4M3 / 1 E5M2, plus 16 for weights), output classes written (8*out_e5m2 +
  // fclass), group sizes in quads, consecutive groups of a segment sharing a row
  bit            st_f8_in[int];
  bit            st_f8_out[int];
  bit            st_f8_grp[int];
  int            st_f8_adj;
  int            st_fp8_layers;    // FP8-operand compute commands run
  // outputs of the last compute or pool command before residual, zero point and
  // activation (generator checks): all, saturated (INT8: q outside -128..127; BF16:
  // infinite or NaN) and zero
  int            st_q_n;
  int            st_q_sat;
  int            st_q_zero;
  int            st_acc_zero;      // binary32 accumulators of +-0 (cancellation)
  longint        st_folds;         // INT4 partials folded into sums (all commands)
  bit            st_sclass[int];   // INT4 scale classes folded (ri_fp::bclass)
  longint        last_nz_macs;
  ri_layer       last_layer;
  longint        cur_desc_addr;    // external address of the executing descriptor
  // poison_count of compute and pool commands: poisoned lanes of the post-processor's
  // writes (post_writes), or with 0 the distinct poisoned lanes written
  bit            pc_per_write = 1;
  // Command overlap (formats chapter): a resident compute command with wait_prev = 0 that
  // follows a resident compute command may run while the earlier one drains. ovl_lanes
  // holds the scratchpad lanes written by the commands such a command may overlap (the
  // chain of resident compute commands back to the last one that waited); ovl_prev says
  // whether the previous command was a resident compute command.
  bit            ovl_lanes[longint];
  bit            ovl_prev;
  int            n_ovl_err;        // commands flagged (stimulus errors)
  bit            ovl_report = 1;   // flag as an error (0: count only, for the model's self-test)
  // slot groups issued by each compute command (model index), over every pixel group
  int            cmd_groups[int];
  int            cur_groups;

  // errors
  ri_bus_faults   bus;
  ri_errlog_model elog;
  bit            fatal;            // a fatal error stopped the block
  longint        sw_abort_at[int]; // ring index -> abort point (bytes of the command done)
  int            cur_cmd;
  int            cur_tag;
  int            db_rep0;          // first report of the current doorbell (elog.reps)
  bit            db_cp_rep;        // the doorbell made a fetch, descriptor or record report
  // first error of the executing command and whether it aborts
  int            ce_cls;
  longint        ce_addr;
  bit [31:0]     ce_info;
  bit [31:0]     ce_info_dc;
  bit            ce_addr_dc;
  bit            ce_abort;
  bit            ce_hung;
  // Scratchpad SECDED (scratchpad chapter; errors chapter, Corrected errors and Error
  // injection): codeword bits flipped in a stored sub-word (lane index -> mask), the armed
  // single-shot injection of INJ_CTRL target 1, the corrected-read counter and threshold.
  bit [72:0]     spm_cw_err[longint];
  bit            spm_inj_armed;
  bit [72:0]     spm_inj_mask;
  longint        ce_spm;
  longint        ce_thresh = 1;
  // Accumulator SECDED injection (INJ_CTRL target 2, accumulator chapter): the armed mask,
  // the corrected-word counter, the output element of the current command made
  // uncorrectable (-1 none) and the scratchpad bytes whose value is not predicted (an
  // output computed from an uncorrectable accumulator word).
  bit            acc_inj_armed;
  bit [39:0]     acc_inj_mask;
  longint        ce_acc;
  int            acc_x_idx;
  bit            spm_vx[longint];
  // Scratchpad injection on every write (INJ_CTRL.EVERY with target 1) until disarmed.
  bit            spm_inj_every;
  // Codeword errors removed by a later full write: lane -> mask and the model command
  // whose write removed it (a scrubber read that the probe saw before that write still
  // met the error, scrub_read).
  bit [72:0]     spm_cw_hist[longint];
  int            spm_cw_hist_cmd[longint];
  // Uncorrectable sub-words found by a command's reads: undone when the observed reports
  // show the read did not happen (observed_reports).
  typedef struct {
    int        cmd;
    longint    ln;
    bit [72:0] mask;
    bit        pois;
    longint    waddr;
  } ue_read_s;
  ue_read_s      spm_ue_reads[$];
  // Internal FIFO parity injection (INJ_CTRL target 4; errors chapter, Internal FIFO
  // parity): the armed single shot, and its outcome once a command wrote the storage.
  bit            fifo_inj_armed;
  int            fifo_inj_id;
  bit            fifo_inj_ctrl;
  ri_fifo_par::out_s fifo_o;
  bit            axi_w_stuck;      // a W-order FIFO error: its write burst stays outstanding
  // A shot armed while a command executes (inject_fifo_mid): ring index -> shot, and the
  // shot the executing command takes (fifo_mid_take; fifo_mid_hit once taken).
  typedef struct {
    int id;
    bit ctrl;
    bit in_cmd;
  } fifo_mid_s;
  fifo_mid_s     fifo_mid[int];
  bit            fifo_mid_cur;     // the executing command takes the shot
  fifo_mid_s     fifo_mid_shot;
  bit            fifo_mid_hit;
  // INT4: the next scale record pushed leaves the queue poisoned (ID 29 data shot)
  bit            sc_q_pois;
  // Poison not predicted after a data-field FIFO error: scratchpad lanes -> group (the
  // model command that wrote them); a group marked in pdc_sure holds at least one
  // poisoned lane. External bytes whose value is predicted but whose poison is not.
  int            spm_pdc[longint];
  bit            pdc_sure[int];
  bit            exp_pois_dc[longint unsigned];
  // descriptor of every executed command (model index)
  bit [DESC_BITS-1:0] cmd_desc[int];
  // Load bursts in the order the model executes them (load_row), recorded while ld_log
  // is set: model command, burst address and length, burst index within its load task
  // and the load ID the DMA engine chapter's rule (Load path) gives it; after_abort: the
  // command had aborted by then (the block may not issue the burst).
  typedef struct {
    int              cmd;
    longint unsigned addr;
    int              len;
    int              n;
    int              id;
    bit              after_abort;
  } ld_bst_s;
  bit            ld_log;
  int            rmw_ue_cmd = -1;  // last command with an uncorrectable read-modify-write
  ld_bst_s       ld_bst[$];

  function new(cfg_t c, ri_sparse_mem init_ext, ri_err_map e);
    cfg = c;
    ext = init_ext.copy();
    errs = e;
    bus = new(e, c.WORD_BITS / 8);
    elog = new();
    spm = new[c.SPM_BYTES];
    spm_pois = new[c.SPM_BYTES];
    spm_def = new[c.SPM_BYTES];
    foreach (spm_def[i]) begin
      spm_def[i] = 0;
      spm_pois[i] = 0;
      spm[i] = 0;
    end
  endfunction

  // A scratchpad reset does not clear the RAMs: after a block reset everything the
  // previous commands wrote is unknown.
  function void block_reset(ri_sparse_mem cur_ext);
    ext = cur_ext.copy();
    foreach (spm_def[i]) spm_def[i] = 0;
    cons = 0;
    stopped = 0;
    exp_wr.delete();
    exp_wr_cmd.delete();
    exp_wr_pois.delete();
    exp_dontcare.delete();
    exp_maybe.delete();
    exp_part_v.delete();
    exp_part_p.delete();
    exp_part_cmd.delete();
    exp_cpl.delete();
    n_irq_done = 0;
    n_cmd_err = 0;
    ovl_lanes.delete();
    ovl_prev = 0;
    fatal = 0;
    sw_abort_at.delete();
    sw_abort_prev.delete();
    spm_cw_err.delete();
    spm_inj_armed = 0;
    ce_spm = 0;
    ce_thresh = 1;
    acc_inj_armed = 0;
    ce_acc = 0;
    spm_vx.delete();
    spm_inj_every = 0;
    spm_cw_hist.delete();
    spm_cw_hist_cmd.delete();
    spm_ue_reads.delete();
    fifo_inj_armed = 0;
    axi_w_stuck = 0;
    spm_pdc.delete();
    pdc_sure.delete();
    elog.block_reset();
    bus.policy = 0;
    bus.wdog_rd = 4096;
    bus.wdog_wr = 4096;
    bus.drain = 65536;
  endfunction

  // ---------------------------------------------------------------- error stimulus
  // ERR_POLICY, WDOG_RD, WDOG_WR, DRAIN_LIMIT as written by the test.
  function void set_policy(int p);
    bus.policy = p;
  endfunction

  function void set_limits(longint wd_rd, longint wd_wr, longint drain_limit);
    bus.wdog_rd = wd_rd;
    bus.wdog_wr = wd_wr;
    bus.drain = drain_limit;
  endfunction

  // CTRL.SW_ABORT while the command at ring index idx (its next execution) executes,
  // after 'at' bytes of its transfer (DMA; 0 for a compute or pool command): data errors
  // on beats wholly before that point come first and are its record's first error.
  function void sw_abort(int idx, longint at = 0);
    sw_abort_at[idx & 16'hFFFF] = at;
  endfunction

  // CTRL.SW_ABORT while two commands are in flight (command overlap): the earlier at ring
  // index ia draining, the later at ib executing (the test sees both in flight from the
  // probe). Both records are ABORTED with class SW_ABORT, in ring order; the abort pulse
  // makes one report (errors chapter, Two commands in flight).
  bit            sw_abort_prev[int]; // ring index -> aborted by the earlier command's abort

  // The reports of the command at ring index idx (its latest execution) came after the
  // later command (tag) was dispatched, as the test saw from the probe: they carry that
  // tag in the capture (ERR_FIRST2 holds the tag of the last dispatched command).
  function void reps_tag(int idx, int tag);
    int cmd = -1;
    foreach (exp_cpl[k]) if (exp_cpl[k].rec.desc_index == 16'(idx)) cmd = exp_cpl[k].cmd;
    foreach (elog.reps[i]) if (elog.reps[i].cmd == cmd) elog.reps[i].tag = tag;
  endfunction
  function void sw_abort_two(int ia, int ib);
    sw_abort_at[ia & 16'hFFFF] = 0;
    sw_abort_prev[ib & 16'hFFFF] = 1;
  endfunction

  // INJ_CTRL target 1 armed (single shot) with the 73-bit mask: the first sub-word the
  // next DMA or band load writes is stored with those codeword bits flipped (data 0..63,
  // poison 64, check bits 65..72). One flipped bit is corrected on every read until a
  // read writes it back; two make the sub-word uncorrectable; more are not predicted.
  // With every set (INJ_CTRL.EVERY) every requester write of a DMA or band load stores its
  // first written sub-word so until inject_spm_off() (ARM cleared).
  function void inject_spm(bit [72:0] mask, bit every = 0);
    spm_inj_armed = 1;
    spm_inj_mask = mask;
    spm_inj_every = every;
    if ($countones(mask) > 2)
      ri_log::error($sformatf("stimulus error: %0d flipped codeword bits are not predicted",
                              $countones(mask)));
  endfunction

  // INJ_CTRL target 2 armed (single shot): the next accumulator entry write that writes
  // row 0 stores word 0 (row 0, lane 0) with the mask's code word bits flipped (data 0..31,
  // poison 32, check 33..39). That write is the first slot group of the next compute
  // command's first pixel group whose block row has a row-0 element (INT8: any; BF16: a
  // quad of row tag 0), so the word holds output channel 4 * (block row) of the group's
  // first pixel. One flipped bit is corrected at the next read (CE_ACC); two make the
  // word uncorrectable: ACC_UE (source ACC, the entry's address not predicted, word 0)
  // and that output poisoned, its value not predicted.
  function void inject_acc(bit [39:0] mask);
    acc_inj_armed = 1;
    acc_inj_mask = mask;
    if ($countones(mask) > 2)
      ri_log::error($sformatf("stimulus error: %0d flipped code word bits are not predicted",
                              $countones(mask)));
  endfunction

  // The armed accumulator injection at the first group of block row b of pixel group p0.
  function void acc_inject_at(ri_layer l, const ref ri_tile_s seg[$], input int b,
                              input int p0, input int np, ref bit accp[]);
    bit row0 = 0;
    int m = 4 * b;
    foreach (seg[i]) if (l.dtype == DT_INT8 || seg[i].pattern[15:12] != 0) row0 = 1;
    if (!acc_inj_armed || !row0) return;
    acc_inj_armed = 0;
    if ($countones(acc_inj_mask) == 1) begin
      if (ce_acc != 32'hFFFF_FFFF) ce_acc++;
      if (ce_thresh != 0 && ce_acc >= ce_thresh) elog.ev_ce = 1;
      return;
    end
    if (fifo_inj_armed && fifo_inj_id == 15)
      ri_log::error("stimulus error: FIFO 15 shot with an accumulator report is not predicted");
    cmd_err(ERR_ACC_UE, SRC_ACC, 0, 0, bus.pol(ERR_ACC_UE), 32'h1_FF00, 1);
    if (m < l.out_c) begin
      accp[m * np + p0] = 1;
      acc_x_idx = m * np + p0;
    end
  endfunction

  // ---------------------------------------------------------------- internal FIFO parity
  // INJ_CTRL target 4 armed (single shot) with inj_mask[4:0] = id and inj_mask[5] = ctrl
  // while the block is idle, before the doorbell of the commands it concerns: the first
  // command of the model's order that writes the storage (ri_fifo_par::writes: a compute
  // command, a store, a load, the next descriptor fetch or the next AXI write burst) takes
  // the errors chapter's outcome (ri_fifo_par::outcome under the ERR_POLICY in force): the
  // unit's report, and the command aborts, completes POISONED, has its descriptor rejected
  // (ID 23 data: RPOISON, tag 0) or the block stops (CTRL_PAR: no record from that
  // command on). Which lanes a data-field error poisons is a cycle-level event (the entry
  // the shot lands in): the model marks the lanes the command writes as poison not
  // predicted (spm_pdc; a compute command's outputs hold at least one poisoned lane) and
  // its poison count as not predicted. A storage no command writes keeps the shot armed
  // (fifo_inj_armed).
  function void inject_fifo(int id, bit ctrl);
    fifo_inj_armed = 1;
    fifo_inj_id = id;
    fifo_inj_ctrl = ctrl;
  endfunction

  // INJ_CTRL target 4 armed (single shot, storage id, field bit ctrl) while the command
  // at ring index idx executes (its next execution), declared before the doorbell that
  // runs it. The errors chapter gives the shot to the next write of the storage after the
  // arm; whether idx still writes the storage after the arm is a cycle-level event that
  // the test hands the model as in_cmd (its stimulus makes it certain, and it checks the
  // outcome from INJ_CTRL.ARM and the bus): in_cmd = 1, idx takes the shot (a command
  // kind that never writes the storage is a stimulus error) with the outcome of
  // ri_fifo_par; the lanes a data-field error poisons are not predicted over all of the
  // command's outputs (a load: every row it writes), and the report's order against the
  // command's other reports is not predicted. in_cmd = 0: idx writes no more of it, so
  // the shot is armed from the end of idx as between commands (inject_fifo). IDs 23 (the
  // descriptor fetch runs ahead of execution) and 28 (the completion records of earlier
  // commands share the W-order FIFO) are not predicted mid-command.
  function void inject_fifo_mid(int idx, int id, bit ctrl, bit in_cmd);
    fifo_mid[idx & 16'hFFFF] = '{id: id, ctrl: ctrl, in_cmd: in_cmd};
  endfunction

  // The shot declared for the executing command (inject_fifo_mid with in_cmd = 1) when a
  // command of kind k writes its storage: taken once, its outcome in fifo_o.
  function bit fifo_mid_take(int k, bit res = 0, bit pwl = 0, bit int4 = 0);
    if (!fifo_mid_cur || fifo_mid_hit ||
        !ri_fifo_par::writes(fifo_mid_shot.id, k, res, pwl, int4))
      return 0;
    fifo_mid_hit = 1;
    fifo_o = ri_fifo_par::outcome(fifo_mid_shot.id, fifo_mid_shot.ctrl, bus.policy);
    return 1;
  endfunction

  // INJ_CTRL.ARM cleared by software.
  function void inject_fifo_off();
    fifo_inj_armed = 0;
  endfunction

  // The armed shot when a command of kind k (ri_fifo_par::K_*) writes its storage: taken
  // (the block clears ARM), its outcome in fifo_o.
  function bit fifo_shot(int k, bit res = 0, bit pwl = 0, bit int4 = 0);
    if (!fifo_inj_armed || !ri_fifo_par::writes(fifo_inj_id, k, res, pwl, int4)) return 0;
    fifo_inj_armed = 0;
    fifo_o = ri_fifo_par::outcome(fifo_inj_id, fifo_inj_ctrl, bus.policy);
    return 1;
  endfunction

  // A command whose storages the model does not list (pool commands, the DMA storages of
  // band streaming): an armed shot that it may write is a stimulus error.
  function void fifo_unpredicted(bit hit, string what);
    if (fifo_inj_armed && hit)
      ri_log::error($sformatf("stimulus error: FIFO %0d shot armed across %s is not predicted",
                              fifo_inj_id, what));
  endfunction

  // The shot's outcome in the executing command: the report (address 0, the detail the
  // chapter defines), abort unless it is a data error under a clear policy bit, fatal
  // for CTRL_PAR. Returns 1 for a poisoned completion.
  function bit fifo_cmd_err();
    ri_fifo_par::out_s o = fifo_o;
    cmd_err(o.cls, o.src, 0, o.info, o.outcome != ri_fifo_par::O_POISON, ~o.info_mask);
    if (o.outcome == ri_fifo_par::O_FATAL) ce_hung = 1;
    return o.outcome == ri_fifo_par::O_POISON;
  endfunction

  // Scratchpad lanes [a0, a1) get poison not predicted, in group g.
  function void pdc_mark(longint a0, longint a1, int g, bit sure);
    for (longint ln = a0 >> 3; ln <= (a1 - 1) >> 3; ln++) spm_pdc[ln] = g;
    if (sure) pdc_sure[g] = 1;
  endfunction

  // ---------------------------------------------------------------- descriptor queue
  // INJ_CTRL target 3 armed with a mask the head check detects (an odd count of flipped
  // bits in a 32-bit group), observed to land on a descriptor fetched while ring index idx
  // executes (the test arms it once STATUS shows idx executing; the fetch of the next
  // descriptor follows the doorbell): DQ_PARITY (source CP, address and detail 0, the
  // tag of idx at capture), fatal (errors chapter, Fatal errors): idx and every later
  // command get no record, RING_CONS stays at idx, the scratchpad bytes idx writes are
  // undefined and its external bytes may or may not be written. The model executed idx
  // at its doorbell; this takes its record back.
  function void inject_dq(int idx);
    ri_exp_cpl_s keep[$];
    int          cmd = -1;
    int          tag = -1;
    idx &= 16'hFFFF;
    foreach (exp_cpl[k])
      if (exp_cpl[k].rec.desc_index == 16'(idx)) begin
        cmd = exp_cpl[k].cmd;
        tag = int'(exp_cpl[k].rec.tag);
      end
    if (cmd < 0) begin
      ri_log::error($sformatf("inject_dq: ring index %0d has not executed", idx));
      return;
    end
    foreach (exp_cpl[k]) begin
      ri_exp_cpl_s c = exp_cpl[k];
      if (c.cmd < cmd) begin
        keep.push_back(c);
        continue;
      end
      rec_retract(c);
    end
    exp_cpl = keep;
    elog.report(ERR_DQ_PARITY, SRC_CP, 0, 0, cmd, tag, 1);
    fatal = 1;
    cons = idx;
  endfunction

  // Record c and its command's effects are taken back (a fatal error ended the command
  // before its record): the record slot may keep an earlier record, the command's external
  // bytes may or may not be written, its scratchpad bytes are undefined.
  function void rec_retract(ri_exp_cpl_s c);
    longint ca = cpl_base + 32 * (c.rec.desc_index & ((1 << ring_log2) - 1));
    for (int i = 0; i < CPL_BYTES; i++) begin
      exp_wr.delete(ca + i);
      exp_wr_cmd.delete(ca + i);
      exp_dontcare.delete(ca + i);
      exp_maybe[ca+i] = 1;
    end
    outputs_maybe(c.cmd);
    if (c.irq_en) n_irq_done--;
    if (c.rec.status == CPL_ABORTED) n_cmd_err--;
    if (cmd_desc.exists(c.cmd)) begin
      bit [DESC_BITS-1:0] d = cmd_desc[c.cmd];
      if (d[7:0] == OP_DMA) begin
        ri_dma_op op = new();
        op.from_bits(d);
        if (op.dir == 0) dma_undef(op);
      end else if (d[7:0] == OP_COMPUTE || d[7:0] == OP_POOL) begin
        ri_layer l = new();
        l.from_bits(d);
        if (l.ext_io) mark_bufs_undefined(l);
        else mark_out_dontcare(l, c.cmd);
      end
    end
  endfunction

  // ---------------------------------------------------------------- scrubber
  // The scrubber read word w (observed from the probe's scrubber grants, in grant order;
  // scratchpad chapter, Scrubber and Correct-on-read): a sub-word with one flipped
  // codeword bit is corrected (CE_SPM) and written back; an uncorrectable one is reported
  // (SPM_UE, source SCRUB, the word's byte address, info[19:16] SPM_P_SCRUB, [7:0] the
  // lowest uncorrectable sub-word, the syndrome not predicted) to the error log only (the
  // scrubber reads for no command: no record changes; the tag at capture is not
  // predicted) and is written back poisoned. before_cmd >= 0: the probe saw the read
  // granted before model command before_cmd wrote the word: the read met the codeword
  // error that write removed, and the write marked its write-back stale (drop rule), so
  // only the count and the report follow. A read of a word no command defined is not
  // predicted (stimulus error).
  function void scrub_read(int w, int before_cmd = -1);
    int wby = cfg.WORD_BITS / 8;
    bit ce = 0;
    int ue = -1;
    for (int s = 0; s < wby / 8; s++) begin
      longint    ln = longint'(w) * wby / 8 + s;
      bit [72:0] m = 0;
      bit        cur = 0;
      for (int i = 0; i < 8; i++)
        if (8 * ln + i >= cfg.SPM_BYTES || !spm_def[8*ln+i]) begin
          ri_log::error($sformatf("stimulus error: scrubber read of undefined word %0d", w));
          return;
        end
      if (before_cmd >= 0 && spm_cw_hist.exists(ln) && spm_cw_hist_cmd[ln] == before_cmd)
        m = spm_cw_hist[ln];
      else if (spm_cw_err.exists(ln)) begin
        m = spm_cw_err[ln];
        cur = 1;
      end
      if (m == 0) continue;
      if ($countones(m) == 1) ce = 1;
      else begin
        if (ue < 0) ue = s;
        if (cur) for (int i = 0; i < 8; i++) spm_pois[8*ln+i] = 1;
      end
      if (cur) spm_cw_err.delete(ln);
    end
    if (ce) count_ce();
    if (ue >= 0) begin
      // its order against reports of commands running meanwhile is not fixed
      bit alone = 1;
      foreach (elog.reps[i])
        if (elog.reps[i].made) begin
          alone = 0;
          elog.reps[i].sure = 0;
        end
      elog.report(ERR_SPM_UE, SRC_SCRUB, longint'(w) * wby,
                  (32'(SPM_P_SCRUB) << 16) | 32'(ue), -1, -1, alone, 32'hFF00);
    end
  endfunction

  // ---------------------------------------------------------------- observed order
  // The error reports a probe saw for the command at ring index idx (its latest
  // execution): class, ERRI_* index and cycle of each. Which of two reports reaches the
  // command processor first is a cycle-level event; the chapter's rule then decides: the
  // first by cycle, among reports of one cycle the lowest ERRI_* index (errors chapter,
  // Command errors: precedence; Outcomes of the required races). The record's first error
  // becomes the model's report of the first observed class, and the error log takes the
  // observed order. A report the model predicted that the probe did not see is allowed
  // only for an uncorrectable word read by an aborted command (the abort stopped the
  // read): the word keeps its codeword error and its old poison. An observed report the
  // model does not predict for the command is an error.
  function void observed_reports(int idx, int cls[$], int erri[$], longint t[$]);
    int          k = -1;
    int          cmd;
    int          ord[$];
    int          pos[$];
    bit          used[int];
    ri_err_rep_s seq[$];
    ri_err_rep_s nrep[$];
    idx &= 16'hFFFF;
    for (int i = exp_cpl.size() - 1; i >= 0 && k < 0; i--)
      if (exp_cpl[i].rec.desc_index == 16'(idx)) k = i;
    if (k < 0) begin
      ri_log::error($sformatf("observed_reports: no record of ring index %0d", idx));
      return;
    end
    cmd = exp_cpl[k].cmd;
    // observed reports sorted by cycle, then ERRI_* index
    foreach (cls[i]) begin
      int at = ord.size();
      foreach (ord[j])
        if (t[i] < t[ord[j]] || (t[i] == t[ord[j]] && erri[i] < erri[ord[j]])) begin
          at = j;
          break;
        end
      ord.insert(at, i);
    end
    foreach (elog.reps[i]) if (elog.reps[i].cmd == cmd) pos.push_back(i);
    foreach (ord[j]) begin
      int hit = -1;
      foreach (pos[q])
        if (!used.exists(q) && elog.reps[pos[q]].cls == cls[ord[j]]) begin
          hit = q;
          break;
        end
      if (hit < 0) begin
        ri_log::error($sformatf("ring index %0d: observed report of class %0d (index %0d) %s",
                                idx, cls[ord[j]], erri[ord[j]], "not predicted by the model"));
        continue;
      end
      used[hit] = 1;
      begin
        ri_err_rep_s r = elog.reps[pos[hit]];
        r.made = 1;
        r.sure = 1;
        seq.push_back(r);
      end
    end
    foreach (pos[q]) begin
      ri_err_rep_s r = elog.reps[pos[q]];
      if (used.exists(q) || !r.made) continue;
      if (r.cls == ERR_SPM_UE && exp_cpl[k].rec.status == CPL_ABORTED) ue_undo(cmd, r.addr);
      else
        ri_log::error($sformatf("ring index %0d: predicted report of class %0d not observed",
                                idx, r.cls));
    end
    // the error log: the command's reports in the observed order, in place of its
    // predicted ones
    foreach (elog.reps[i]) begin
      if (pos.size() != 0 && i == pos[0]) foreach (seq[j]) nrep.push_back(seq[j]);
      if (elog.reps[i].cmd != cmd) nrep.push_back(elog.reps[i]);
    end
    elog.reps = nrep;
    if (seq.size() == 0 || exp_cpl[k].rec.status == CPL_OK) return;
    begin
      ri_exp_cpl_s c = exp_cpl[k];
      c.rec.err_class = 8'(seq[0].cls);
      c.rec.err_info = seq[0].info;
      c.rec.err_addr_lo = seq[0].addr[31:0];
      c.rec.err_addr_hi = seq[0].addr[39:32];
      c.info_dc = seq[0].info_dc;
      c.addr_dc = seq[0].addr_dc;
      c.check_detail = 1;
      c.check_class = 1;
      exp_cpl[k] = c;
      rec_bytes(c);
    end
  endfunction

  // An uncorrectable read of word address wa by command cmd that did not happen.
  function void ue_undo(int cmd, longint wa);
    for (int i = spm_ue_reads.size() - 1; i >= 0; i--)
      if (spm_ue_reads[i].cmd == cmd && spm_ue_reads[i].waddr == wa) begin
        longint ln = spm_ue_reads[i].ln;
        spm_cw_err[ln] = spm_ue_reads[i].mask;
        for (int j = 0; j < 8; j++) spm_pois[8*ln+j] = spm_ue_reads[i].pois;
        spm_ue_reads.delete(i);
      end
  endfunction

  // The expected bytes of record c rewritten (as write_record puts them).
  function void rec_bytes(ri_exp_cpl_s c);
    longint ca = cpl_base + 32 * (c.rec.desc_index & ((1 << ring_log2) - 1));
    bit [CPL_BITS-1:0] rb = c.rec;
    for (int i = 0; i < CPL_BYTES; i++) begin
      if (!exp_wr.exists(ca + i)) continue;
      exp_wr[ca+i] = rb[8*i+:8];
      exp_dontcare.delete(ca + i);
      if (i >= 20 && i < 24) exp_dontcare[ca+i] = 1;
      if ((!c.check_detail || c.info_dc != 0 || c.addr_dc) && i >= 4 && i < 15)
        exp_dontcare[ca+i] = 1;
      if (!c.check_class && i == 3) exp_dontcare[ca+i] = 1;
    end
  endfunction

  // IRQ_STATUS bits written 1 by software (write-one-to-clear).
  function void irq_clear(bit [31:0] v);
    if (v[IRQ_CMD_ERR]) elog.ev_cmd_err = 0;
    if (v[IRQ_FATAL]) elog.ev_fatal = 0;
    if (v[IRQ_CE]) elog.ev_ce = 0;
  endfunction

  // ERR_CLEAR.CE and CE_THRESH.
  function void clear_ce();
    ce_spm = 0;
    ce_acc = 0;
  endfunction

  function void set_ce_thresh(longint t);
    ce_thresh = t;
  endfunction

  // A read (or the read half of a read-modify-write) that corrected a sub-word.
  function void count_ce();
    if (ce_spm != 32'hFFFF_FFFF) ce_spm++;
    if (ce_thresh != 0 && ce_spm >= ce_thresh) elog.ev_ce = 1;
  endfunction

  // Reads of the scratchpad words holding bytes [a, a + n) by a DMA or band store, a
  // window fill or the post-processor's residual read: each
  // word with a corrected sub-word counts once and is written back; an uncorrectable
  // sub-word is reported (SPM_UE, source SPM, the word's byte address, info[7:0] the lowest
  // uncorrectable sub-word, info[19:16] the requester port, not predicted with port_dc,
  // the syndrome not predicted), returns poisoned and is written back poisoned, so a later
  // read reports nothing. Returns the number of reports.
  function int spm_read_words(longint a, longint n, int unsigned port, bit port_dc = 0);
    int nrep = 0;
    int wby = cfg.WORD_BITS / 8;
    if (spm_cw_err.num() == 0) return 0;
    for (longint w = a / wby; w <= (a + n - 1) / wby; w++) begin
      bit ce = 0;
      int ue = -1;
      for (int s = 0; s < wby / 8; s++) begin
        longint ln = w * wby / 8 + s;
        if (!spm_cw_err.exists(ln)) continue;
        if ($countones(spm_cw_err[ln]) == 1) ce = 1;
        else begin
          if (ue < 0) ue = s;
          spm_ue_reads.push_back('{cmd: cur_cmd, ln: ln, mask: spm_cw_err[ln],
                                   pois: spm_lane_pois(8 * ln), waddr: w * wby});
          for (int i = 0; i < 8; i++) spm_pois[8 * ln + i] = 1;
        end
        spm_cw_err.delete(ln);
      end
      if (ce) count_ce();
      if (ue >= 0) begin
        cmd_err(ERR_SPM_UE, SRC_SPM, w * wby, (32'(port) << 16) | 32'(ue), bus.pol(ERR_SPM_UE),
                port_dc ? 32'hF_FF00 : 32'hFF00);
        nrep++;
      end
    end
    return nrep;
  endfunction

  function void inject_spm_off();
    spm_inj_armed = 0;
    spm_inj_every = 0;
  endfunction

  // The armed injection, applied to the first sub-word of a load row written at s0 (with
  // EVERY, to the first written sub-word of every word the row of n bytes writes: the DMA
  // engine writes a word per scratchpad request).
  function void spm_inject_at(longint s0, longint n = 1);
    int wby = cfg.WORD_BITS / 8;
    if (!spm_inj_armed) return;
    if (!spm_inj_every) begin
      spm_inject_ln(s0 >> 3);
      spm_inj_armed = 0;
      return;
    end
    for (longint w = s0 / wby; w <= (s0 + n - 1) / wby; w++)
      spm_inject_ln(((w * wby > s0) ? w * wby : s0) >> 3);
  endfunction

  function void spm_inject_ln(longint ln);
    spm_cw_err[ln] = spm_inj_mask;
    // an uncorrectable sub-word is returned as stored
    if ($countones(spm_inj_mask) >= 2)
      for (int i = 0; i < 64; i++) if (spm_inj_mask[i]) spm[8 * ln + i / 8][i % 8] ^= 1'b1;
  endfunction

  // IRQ_STATUS bits the model expects set (DONE, CE, FATAL, CMD_ERR).
  function bit [3:0] exp_irq_status();
    bit [3:0] v = '0;
    v[IRQ_DONE] = n_irq_done > 0;
    v[IRQ_CE] = elog.ev_ce;
    v[IRQ_CMD_ERR] = elog.ev_cmd_err;
    v[IRQ_FATAL] = elog.ev_fatal;
    return v;
  endfunction

  // An error of the executing command: reported, taken as the record's first error if it
  // is the first, and an abort when abort is set. Reports after the command's abort may
  // or may not be made (responses of bursts already issued).
  function void cmd_err(int cls, int src, longint addr, bit [31:0] info, bit ab,
                        bit [31:0] info_dc = 0, bit addr_dc = 0, bit sure = 1);
    elog.report(cls, src, addr, info, cur_cmd, cur_tag, sure && !ce_abort, info_dc, addr_dc,
                !ce_abort);
    if (ce_cls == ERR_NONE) begin
      ce_cls = cls;
      ce_addr = addr;
      ce_info = info;
      ce_info_dc = info_dc;
      ce_addr_dc = addr_dc;
    end
    if (ab) ce_abort = 1;
  endfunction

  // A report of the command processor's bus clients (fetch, record) or of a descriptor
  // check: it may come before reports of earlier commands of the same doorbell (the
  // fetch and the checks run ahead of execution), so the doorbell's order is not fixed.
  function void cp_report(int cls, int src, longint addr, bit [31:0] info, bit [31:0] info_dc = 0,
                          bit addr_dc = 0);
    elog.report(cls, src, addr, info, -1, -1, 1, info_dc, addr_dc);
    db_cp_rep = 1;
  endfunction

  function void set_ring(longint rb, int log2, longint cb);
    ring_base = rb;
    ring_log2 = log2;
    cpl_base = cb;
  endfunction

  // Executes descriptors cons .. prod-1 (16-bit indices).
  function void doorbell(int prod);
    db_rep0 = elog.reps.size();
    db_cp_rep = 0;
    while (!stopped && !fatal && cons != (prod & 16'hFFFF)) begin
      exec(cons);
      if (!fatal) cons = (cons + 1) & 16'hFFFF;
    end
    // a fetch, check or record report among reports of the doorbell's commands: their
    // order is open
    if (db_cp_rep) begin
      bit any_cmd = 0;
      for (int i = db_rep0; i < elog.reps.size(); i++) if (elog.reps[i].cmd >= 0) any_cmd = 1;
      if (any_cmd) for (int i = db_rep0; i < elog.reps.size(); i++) elog.reps[i].sure = 0;
    end
  endfunction

  // ---------------------------------------------------------------- helpers
  function void spm_check_lane(longint a, string what);
    longint l = a & ~longint'(7);
    for (int i = 0; i < 8; i++) begin
      if (l + i >= cfg.SPM_BYTES) return;
      if (!spm_def[l + i]) begin
        ri_log::error($sformatf("test reads undefined scratchpad lane %05h (%s)", l, what));
        spm_def[l + i] = 1;  // report each lane once
      end
    end
  endfunction

  function void spm_check_range(longint a, longint n, string what);
    for (longint l = a & ~longint'(7); l < a + n; l += 8) spm_check_lane(l, what);
  endfunction

  function void put_ext(longint unsigned a, bit [7:0] v, bit p, int cmd);
    if (exp_part_v.exists(a)) begin
      exp_part_v.delete(a);
      exp_part_p.delete(a);
      exp_part_cmd.delete(a);
    end
    exp_wr[a] = v;
    exp_wr_cmd[a] = cmd;
    exp_wr_pois[a] = p;
    ext.wr(a, v, p);
  endfunction

  // ---------------------------------------------------------------- command overlap
  bit ovl_keep;  // the command being executed continues the overlap chain

  // Lanes [a0, a1) rounded out to whole 64-bit lanes (a partial lane write changes the
  // lane's poison, so a lane is the unit of a dependency).
  function void ovl_add(longint a0, longint a1);
    for (longint ln = a0 >> 3; ln <= (a1 - 1) >> 3; ln++) ovl_lanes[ln] = 1;
  endfunction

  function longint ovl_hit(longint a0, longint a1);
    for (longint ln = a0 >> 3; ln <= (a1 - 1) >> 3; ln++) if (ovl_lanes.exists(ln)) return 8 * ln;
    return -1;
  endfunction

  // Scratchpad lanes the resident compute command l reads: input rows, weight image,
  // parameter records (and table), INT4 scale table, residual rows. Returns the first
  // lane in the chain's written set, or -1.
  function longint ovl_reads(ri_layer l, output string what);
    longint a;
    for (int y = 0; y < l.in_h; y++) begin
      longint r0 = l.in_base + longint'(y) * l.in_row_pitch;
      a = ovl_hit(r0, r0 + longint'(l.in_w - 1) * l.in_pix_pitch + l.cp() * l.ein());
      if (a >= 0) begin
        what = "input";
        return a;
      end
    end
    what = "weight image";
    a = ovl_hit(l.wt_base, l.wt_base + ri_bbcsr::val_off(l.br(), l.wt_tiles) + l.wt_val_bytes);
    if (a >= 0) return a;
    what = "parameters";
    a = ovl_hit(l.param_base, l.param_base + 16 * l.out_c + ((l.act == ACT_PWL) ? 512 : 0));
    if (a >= 0) return a;
    what = "scale table";
    if (l.wt_int4) begin
      a = ovl_hit(l.scale_addr(), l.scale_end());
      if (a >= 0) return a;
    end
    what = "residual";
    if (l.residual_en)
      for (int y = 0; y < l.out_h; y++) begin
        longint r0 = l.res_base + longint'(y) * l.out_row_pitch;
        a = ovl_hit(r0, r0 + longint'(l.out_w - 1) * l.out_pix_pitch + l.out_c * l.eout());
        if (a >= 0) return a;
      end
    return -1;
  endfunction

  // Called for an accepted resident compute command before it runs: flags stimulus that
  // clears wait_prev on a command depending on its overlap chain, then adds the command's
  // output lanes to the chain.
  function void ovl_step(ri_layer l, int cmd);
    if (l.ext_io) return;
    if (!(ovl_prev && !l.wait_prev)) ovl_lanes.delete();
    else begin
      string what;
      longint a = ovl_reads(l, what);
      if (a >= 0) begin
        string msg = $sformatf({"stimulus error: command %0d (tag %04h) has wait_prev = 0 ",
                                "but reads %s lane %05h that an earlier command it may ",
                                "overlap writes"}, cmd, l.tag, what, a);
        n_ovl_err++;
        if (ovl_report) ri_log::error(msg);
        else ri_log::info(msg);
      end
    end
    for (int y = 0; y < l.out_h; y++) begin
      longint r0 = l.out_base + longint'(y) * l.out_row_pitch;
      ovl_add(r0, r0 + longint'(l.out_w - 1) * l.out_pix_pitch + l.out_c * l.eout());
    end
    ovl_prev = 1;
    ovl_keep = 1;
  endfunction

  // ---------------------------------------------------------------- one descriptor
  bit mid_after;  // the shot declared for this command is armed at its end

  function void exec(int idx);
    longint da = ring_base + 64 * (idx & ((1 << ring_log2) - 1));
    bit [DESC_BITS-1:0] d;
    bit dpois = 0;
    bit [1:0] dresp = 0;
    ri_exp_cpl_s c;
    cpl_rec_t r;
    int cmd = n_cmds++;
    int fr;
    int nby = cfg.WORD_BITS / 8;
    cur_desc_addr = da;
    cur_cmd = cmd;
    cur_tag = -1;
    // the fetch: one read burst of the descriptor slot on the fetch ID
    fr = bus.match(0, AXI_ID_FETCH, da);
    for (int i = 0; i < DESC_BYTES; i++) begin
      int b = i / nby;
      d[8*i +: 8] = ext.rd(da + i);
      dpois |= ext.rd_pois(da + i) |
               bus.rd_pois(fr, b, DESC_BYTES / nby - 1, da + b * nby, da + i);
      if (bus.rd_resp(fr, b, DESC_BYTES / nby - 1, da + b * nby) != 0) dresp = 1;
    end
    case (bus.hold_outcome(fr, 0))
      ri_bus_faults::HOLD_TIMEOUT:
        cp_report(ERR_TIMEOUT, SRC_AXI, 0, 32'(AXI_ID_FETCH << 4));
      ri_bus_faults::HOLD_HUNG: begin
        // the fetch never returns: HUNG after DRAIN_LIMIT, no record from here on
        cp_report(ERR_TIMEOUT, SRC_AXI, 0, 32'(AXI_ID_FETCH << 4));
        cp_report(ERR_HUNG, -1, 0, 0, '1, 1);
        fatal = 1;
        n_cmds--;
        return;
      end
      default: ;
    endcase
    cmd_desc[cmd] = d;
    // an armed shot on the descriptor-fetch return buffer (ID 23): data, the descriptor
    // arrives poisoned and is rejected; control, fatal before the command runs
    if (fifo_shot(ri_fifo_par::K_FETCH)) begin
      cp_report(fifo_o.cls, fifo_o.src, 0, fifo_o.info, ~fifo_o.info_mask);
      if (fifo_o.outcome == ri_fifo_par::O_FATAL) begin
        fatal = 1;
        n_cmds--;
        return;
      end
      dpois = 1;
    end
    ce_cls = ERR_NONE;
    ce_addr = 0;
    ce_info = 0;
    ce_info_dc = 0;
    ce_addr_dc = 0;
    ce_abort = 0;
    ce_hung = 0;
    // a shot armed while this command executes (inject_fifo_mid)
    fifo_mid_cur = 0;
    fifo_mid_hit = 0;
    mid_after = 0;
    if (fifo_mid.exists(idx & 16'hFFFF)) begin
      fifo_mid_s m = fifo_mid[idx & 16'hFFFF];
      fifo_mid.delete(idx & 16'hFFFF);
      if (m.id == FID_DMA_FETCH || m.id == FID_DMA_WORD)
        ri_log::error($sformatf("stimulus error: FIFO %0d shot armed mid-command %s", m.id,
                                "is not predicted"));
      // the new shot replaces an armed one (software clears ARM before the mask write)
      fifo_inj_armed = 0;
      fifo_mid_shot = m;
      if (m.in_cmd) fifo_mid_cur = 1;
      else mid_after = 1;
    end
    r = '0;
    r.tag = d[31:16];
    r.desc_index = 16'(idx);
    c.check_detail = 1;
    c.check_class = 1;
    c.irq_en = d[8];
    // every command but an accepted resident compute command ends an overlap chain
    // (exec_compute keeps it going)
    ovl_keep = 0;
    c.info_dc = 0;
    c.addr_dc = 0;
    if (dresp || dpois) begin
      // a descriptor that cannot be read: rejected, its record carries the read error
      // with the descriptor address (errors chapter, exceptions to the class table)
      r.status = CPL_ABORTED;
      r.err_class = dresp ? ERR_RD_BUS : ERR_RPOISON;
      r.err_addr_lo = da[31:0];
      r.err_addr_hi = da[39:32];
      r.tag = 0;
      c.irq_en = 0;
      cp_report(int'(r.err_class), SRC_CP, da, 0);
    end else begin
      cur_tag = int'(d[31:16]);
      case (d[7:0])
        OP_DMA:     exec_dma(d, cmd, r, c);
        OP_COMPUTE: exec_compute(d, cmd, r, c);
        OP_POOL:    exec_pool(d, cmd, r, c);
        default: desc_reject(DCHK_OPCODE, 0, r, c);
      endcase
      if (r.status == CPL_ABORTED && r.err_class == ERR_DESC)
        desc_report(r, c);
    end
    if (!ovl_keep) begin
      ovl_lanes.delete();
      ovl_prev = 0;
    end
    if (fifo_mid_cur && !fifo_mid_hit)
      ri_log::error($sformatf("stimulus error: command %0d does not write FIFO %0d, so it %s",
                              cmd, fifo_mid_shot.id, "cannot take the shot armed while it runs"));
    if (fifo_mid_hit) begin
      // the shot's report against the command's other reports: order not predicted
      int nrep = 0;
      foreach (elog.reps[i]) if (elog.reps[i].cmd == cmd) nrep++;
      if (nrep > 1) begin
        unsure_cmd_reps();
        c.check_class = 0;
        c.check_detail = 0;
      end
    end
    fifo_mid_cur = 0;
    if (mid_after) inject_fifo(fifo_mid_shot.id, fifo_mid_shot.ctrl);
    if (ce_hung) begin
      // fatal during the command: no record, nothing after it executes
      fatal = 1;
      n_cmds--;
      return;
    end
    c.rec = r;
    c.cmd = cmd;
    exp_cpl.push_back(c);
    write_record(idx, c);
  endfunction

  // A rejected descriptor (command processor chapter, descriptor checks): ABORTED, DESC,
  // err_info {word, code} of the first failing check, err_addr the descriptor address.
  function void desc_reject(int code, int word, inout cpl_rec_t r, inout ri_exp_cpl_s c);
    r.status = CPL_ABORTED;
    r.err_class = ERR_DESC;
    r.err_info = {16'h0, 8'(word), 8'(code)};
    r.err_addr_lo = cur_desc_addr[31:0];
    r.err_addr_hi = cur_desc_addr[39:32];
    c.check_detail = 1;
  endfunction

  // The log entry of a rejected descriptor (DESC, source CP, the descriptor address,
  // info {word, code}).
  function void desc_report(const ref cpl_rec_t r, const ref ri_exp_cpl_s c);
    cp_report(ERR_DESC, SRC_CP, cur_desc_addr, r.err_info);
  endfunction

  // The record write of expected record c at ring index idx: its bytes, its B response
  // (a B error is logged only; a withheld B reports TIMEOUT on the record ID, or stops
  // the block with HUNG), the interrupt events and stop on error.
  function void write_record(int idx, ri_exp_cpl_s c);
    longint ca = cpl_base + 32 * (idx & ((1 << ring_log2) - 1));
    bit [CPL_BITS-1:0] rb = c.rec;
    int rr = bus.match(1, AXI_ID_CPL, ca);
    bit [1:0] bresp = bus.wr_resp(rr, ca, CPL_BYTES);
    int ho = bus.hold_outcome(rr, 1);
    if (fifo_shot(ri_fifo_par::K_AXI_WR)) begin
      // the W-order FIFO entry of the record's burst fails: fatal, no further W beat
      // leaves, so the record is not written and its burst stays outstanding
      cp_report(fifo_o.cls, fifo_o.src, 0, fifo_o.info, ~fifo_o.info_mask);
      // its B never comes: the record ID's watchdog may report a TIMEOUT later
      elog.report(ERR_TIMEOUT, SRC_AXI, 0, 32'h100 | 32'(AXI_ID_CPL << 4), -1, -1, 0, 0, 1, 0);
      fatal = 1;
      axi_w_stuck = 1;
      void'(exp_cpl.pop_back());
      return;
    end
    for (int i = 0; i < CPL_BYTES; i++) begin
      if (bresp != 0) begin
        // a write answered with an error is not applied: the record may be seen on the
        // bus only, and whatever an earlier record left in the slot may stay or not
        exp_wr.delete(ca + i);
        exp_wr_cmd.delete(ca + i);
        exp_wr_pois.delete(ca + i);
        exp_dontcare.delete(ca + i);
        exp_maybe[ca + i] = 1;
        continue;
      end
      put_ext(ca + i, rb[8*i +: 8], 0, c.cmd);
      // cycles, and detail fields the model does not predict, are judged by the
      // scoreboard's record check instead
      if (i >= 20 && i < 24) exp_dontcare[ca + i] = 1;
      if ((!c.check_detail || c.info_dc != 0 || c.addr_dc) && i >= 4 && i < 15)
        exp_dontcare[ca + i] = 1;
      if (!c.check_class && i == 3) exp_dontcare[ca + i] = 1;
    end
    if (bresp != 0) cp_report(ERR_WR_BUS, SRC_CP, ca, 0);
    if (ho != ri_bus_faults::HOLD_NONE)
      cp_report(ERR_TIMEOUT, SRC_AXI, 0, 32'h100 | 32'(AXI_ID_CPL << 4));
    if (ho == ri_bus_faults::HOLD_HUNG) begin
      // written, but its B never comes: the consumer index stops before it
      cp_report(ERR_HUNG, -1, 0, 0, '1, 1);
      fatal = 1;
      return;
    end
    if (c.irq_en) n_irq_done++;
    if (c.rec.status == CPL_ABORTED) begin
      n_cmd_err++;
      elog.ev_cmd_err = 1;
      if (stop_on_err) stopped = 1;
    end
  endfunction

  // ---------------------------------------------------------------- DMA
  // A DMA command, row by row and burst by burst as the DMA engine cuts them. Load: each
  // R beat answers the fault map's response (a rule's on its chosen beats, else the
  // address ranges') and RPOISON per 64-bit lane (ranges, a rule's lanes, or stored
  // poison of any byte of the lane); an error response poisons the whole beat. A
  // scratchpad lane takes the poison of the bytes the row writes into it when the row
  // covers it whole, else its old poison ORed with them (scratchpad chapter,
  // read-modify-write). Each beat with SLVERR/DECERR reports RD_BUS (before RPOISON on
  // the same beat), each other beat with RPOISON on a lane the row uses reports RPOISON;
  // with the class's ERR_POLICY bit set the first one aborts. Store: WPOISON per 64-bit
  // lane of a beat when any byte the row writes into it comes from a poisoned scratchpad
  // lane; a B with SLVERR/DECERR aborts (WR_BUS, burst address). A withheld response
  // past the watchdog limit aborts with TIMEOUT (address of the burst), past DRAIN_LIMIT
  // as well it is fatal (HUNG). poison_count counts, row by row, the poisoned lanes of
  // the scratchpad writes (load) or of the W beats (store).
  function void exec_dma(bit [DESC_BITS-1:0] d, int cmd, inout cpl_rec_t r,
                         inout ri_exp_cpl_s c);
    ri_dma_op op = new();
    int nby = cfg.WORD_BITS / 8;
    int npois = 0;
    int nbst = 0;          // bursts of the command so far (load: ID parity)
    int err_bst = -1;      // burst of the command's first load data error
    longint done = 0;      // bytes of the transfer before the current beat
    longint ab_at = -1;    // software abort point, -1 none
    bit fpois = 0;         // a data-field FIFO error poisons lanes not predicted
    bit fdata = 0;         // a data-field FIFO error, poisoned completion or abort
    bit pdc_g[int];        // groups of not-predicted poison the store reads
    op.from_bits(d);
    if (!op.check(d, cfg.SPM_BYTES)) begin
      desc_reject(op.chk_code, op.chk_word, r, c);
      return;
    end
    if (sw_abort_at.exists(r.desc_index)) begin
      ab_at = sw_abort_at[r.desc_index];
      sw_abort_at.delete(r.desc_index);
    end
    // an armed FIFO shot on a storage of the transfer: its first write is the task's
    // first (store: its first W burst is also the next AXI write burst)
    if (fifo_shot((op.dir == 0) ? ri_fifo_par::K_LOAD : ri_fifo_par::K_STORE) ||
        fifo_mid_take((op.dir == 0) ? ri_fifo_par::K_LOAD : ri_fifo_par::K_STORE)) begin
      fpois = fifo_cmd_err();
      fdata = fifo_o.cls == ERR_FIFO_DATA;
    end else if (op.dir == 1 && fifo_shot(ri_fifo_par::K_AXI_WR)) begin
      void'(fifo_cmd_err());
      // the burst's B never comes: the store ID's watchdog may report a TIMEOUT later
      elog.report(ERR_TIMEOUT, SRC_AXI, 0, 32'h100 | 32'(AXI_ID_STORE << 4), cmd, cur_tag, 0, 0, 1,
                  0);
      axi_w_stuck = 1;
    end
    for (int pl = 0; pl < op.planes; pl++) begin
      for (int rw = 0; rw < op.rows; rw++) begin
        longint e0 = op.ext_addr + pl * op.ext_plane_stride + rw * op.ext_row_stride;
        longint s0 = op.spm_addr + pl * op.spm_plane_stride + rw * op.spm_row_stride;
        e0 &= 40'hFF_FFFF_FFFF;
        if (op.dir == 0) load_row(e0, s0, op.row_bytes, ab_at, npois, nbst, err_bst, done);
        else begin
          bit elp[longint unsigned];
          spm_check_range(s0, op.row_bytes, "DMA store");
          void'(spm_read_words(s0, op.row_bytes, SPM_P_DMA_RD));
          for (int b = 0; b < op.row_bytes; b++)
            if (spm_lane_pois(s0 + b)) elp[(e0 + b) >> 3] = 1;
          npois += elp.num();
          for (int b = 0; b < op.row_bytes; b++) begin
            longint unsigned e = e0 + b;
            put_ext(e, spm[s0 + b], elp.exists(e >> 3), cmd);
            if (spm_vx.exists(s0 + b)) exp_dontcare[e] = 1;
            if (fdata) exp_pois_dc[e] = 1;
            if (spm_pdc.num() != 0 && spm_pdc.exists((s0 + b) >> 3)) begin
              exp_pois_dc[e] = 1;
              pdc_g[spm_pdc[(s0 + b) >> 3]] = 1;
            end
          end
          store_bursts(e0, op.row_bytes, ab_at, done);
        end
      end
    end
    if (ab_at >= 0 && !ce_abort) sw_abort_now();
    if (ce_abort) begin
      abort_rec(r, c);
      if (op.dir == 0) dma_undef(op);
      else outputs_maybe(cmd);
      return;
    end
    if (op.dir == 0 && fpois && fifo_mid_hit) begin
      // armed mid-command: the landing beat may be in any row
      for (int pl = 0; pl < op.planes; pl++)
        for (int rw = 0; rw < op.rows; rw++) begin
          longint s0 = op.spm_addr + pl * op.spm_plane_stride + rw * op.spm_row_stride;
          pdc_mark(s0, s0 + op.row_bytes, cmd, 0);
        end
    end else begin
      if (op.dir == 0 && fpois) pdc_mark(op.spm_addr, op.spm_addr + op.row_bytes, cmd, 0);
      if (op.dir == 0 && op.planes * op.rows != 1 && fpois)
        ri_log::error(
            "stimulus error: a FIFO data error in a load of several rows is not predicted");
    end
    if (op.dir == 1 && pdc_g.num() != 0) begin
      // lanes whose poison is not predicted: the status is known only when the store reads
      // every lane of a group with at least one poisoned lane
      bit whole = 0;
      foreach (pdc_g[g]) begin
        bit all = pdc_sure.exists(g);
        foreach (spm_pdc[ln]) if (spm_pdc[ln] == g && !store_reads(op, ln)) all = 0;
        if (all) whole = 1;
      end
      c.pc_dc = 1;
      if (!whole && npois == 0 && ce_cls == ERR_NONE)
        ri_log::error("stimulus error: a store of lanes whose poison is not predicted");
      npois += whole ? 1 : 0;
    end
    if (fpois) c.pc_dc = 1;
    r.poison_count = npois;
    if (npois != 0 || ce_cls != ERR_NONE) begin
      r.status = CPL_POISONED;
      r.err_class = ce_cls;
      c.check_detail = 0;
      // a store of stored poison reports no new error: its class is not specified
      c.check_class = (op.dir == 0) || ce_cls != ERR_NONE;
      first_detail(r, c);
    end
  endfunction

  // The detail and address of a completed command's first error (formats chapter,
  // completion record), predicted when the model is sure which of the command's reports
  // came first (its first report is sure; observed_reports settles the order otherwise).
  function void first_detail(inout cpl_rec_t r, inout ri_exp_cpl_s c);
    if (ce_cls == ERR_NONE) return;
    foreach (elog.reps[i])
      if (elog.reps[i].cmd == cur_cmd && elog.reps[i].made) begin
        if (!elog.reps[i].sure || elog.reps[i].cls != ce_cls) return;
        break;
      end
    r.err_info = ce_info;
    r.err_addr_lo = ce_addr[31:0];
    r.err_addr_hi = ce_addr[39:32];
    c.info_dc = ce_info_dc;
    c.addr_dc = ce_addr_dc;
    c.check_detail = 1;
  endfunction

  // One load row of nbytes from external e0 to scratchpad s0 (a DMA load row or a band
  // load row), burst by burst: data, poison and the load data errors and timeouts of its
  // beats (exec_dma). npois adds the row's lanes written with poison; nbst counts the
  // bursts of the load task so far (a DMA load command, or one band's load), err_bst is
  // the task's burst of its first data error and done the bytes of its transfer before
  // the row; ab_at is a software abort point (-1 none). Load ID (DMA engine chapter, Load
  // path): the task's bursts, in row and burst order, go to LOAD0, LOAD1, LOAD0, ...
  // from its first burst on, so burst nbst has ID LOAD0 + nbst mod 2; it names the ID in
  // info[7:4] of the burst's reports and selects the burst rules that name one load ID.
  function void load_row(longint unsigned e0, longint s0, longint nbytes, longint ab_at,
                         inout int npois, inout int nbst, inout int err_bst,
                         inout longint done);
    int nby = cfg.WORD_BITS / 8;
    longint unsigned e1 = e0 + nbytes;
    ri_bus_faults::burst_s bl[$];
    bit old_l[longint];
    bit newp[longint];
    bus.split(e0, nbytes, bl);
    lane_write_begin(s0, s0 + nbytes, old_l);
    foreach (bl[k]) begin
      int lid = load_id(nbst);
      int ru = bus.match(0, lid, bl[k].addr);
      int ho = bus.hold_outcome(ru, 0);
      if (ld_log)
        ld_bst.push_back('{cmd: cur_cmd, addr: bl[k].addr, len: bl[k].len, n: nbst, id: lid,
                           after_abort: ce_abort});
      if (ho != ri_bus_faults::HOLD_NONE && !ce_abort) dma_timeout(bl[k].addr, 0, lid, ho);
      for (int b = 0; b <= bl[k].len; b++) begin
        longint unsigned ba = (bl[k].addr + b * nby) & 40'hFF_FFFF_FFFF;
        bit [1:0] resp = bus.rd_resp(ru, b, bl[k].len, ba);
        bit rpois = 0;
        longint unsigned lo = (ba > e0) ? ba : e0;
        longint unsigned hi = (ba + nby < e1) ? ba + nby : e1;
        if (ab_at >= 0 && !ce_abort && done + longint'(hi - lo) > ab_at) sw_abort_now();
        // a beat with RPOISON on any lane is reported (errors chapter: a load beat with
        // RPOISON), also on a lane of the first or last beat of a row that holds none of
        // the row's bytes; only the row's bytes take the poison
        for (int j = 0; j < nby / 8; j++) begin
          longint unsigned la = ba + 8 * j;
          bit p = bus.rd_pois(ru, b, bl[k].len, ba, la);
          for (int i = 0; i < 8; i++) p |= ext.rd_pois(la + i);
          rpois |= p;
        end
        for (longint unsigned e = lo; e < hi; e++) begin
          longint unsigned la = e & ~longint'(7);
          longint sa = s0 + longint'(e - e0);
          bit p = bus.rd_pois(ru, b, bl[k].len, ba, e);
          for (int j = 0; j < 8; j++) p |= ext.rd_pois(la + j);
          p |= (resp != 0);
          spm[sa] = ext.rd(e);
          spm_pois[sa] = p;
          spm_def[sa] = 1;
          if (spm_pdc.num() != 0) spm_pdc.delete(sa >> 3);
          if (spm_vx.num() != 0) spm_vx.delete(sa);
          if (p) newp[sa >> 3] = 1;
        end
        done += longint'(hi - lo);
        if (resp != 0 || rpois) begin
          int cls = (resp != 0) ? ERR_RD_BUS : ERR_RPOISON;
          // order: the first error is sure only while every error beat lies in a burst
          // of the same load ID (AXI orders the beats of one ID only)
          bit in_order = (err_bst < 0) || ((nbst - err_bst) % 2 == 0);
          if (err_bst < 0) err_bst = nbst;
          if (!in_order) unsure_cmd_reps();
          cmd_err(cls, SRC_DMA, ba, 32'(lid << 4) | 32'(resp), bus.pol(cls), 0, 0, in_order);
        end
      end
      nbst++;
    end
    lane_write_end(s0, s0 + nbytes, old_l);
    spm_write_lanes(s0, s0 + nbytes, SPM_P_DMA_WR);
    spm_inject_at(s0, nbytes);
    npois += newp.num();
  endfunction

  // A requester write of bytes [a0, a1): a sub-word written whole gets a fresh codeword;
  // one written in part is read-modify-written: a corrected read half is counted, an
  // uncorrectable one is reported and leaves the merged sub-word poisoned (scratchpad
  // chapter, Writes and read-modify-write); info[19:16] of the report is the requester port.
  function void spm_write_lanes(longint a0, longint a1, int unsigned port);
    int wby = cfg.WORD_BITS / 8;
    if (spm_cw_err.num() == 0) return;
    for (longint ln = a0 >> 3; ln <= (a1 - 1) >> 3; ln++) begin
      if (!spm_cw_err.exists(ln)) continue;
      if (!(8 * ln >= a0 && 8 * ln + 8 <= a1)) begin
        if ($countones(spm_cw_err[ln]) == 1) count_ce();
        else begin
          for (int i = 0; i < 8; i++) spm_pois[8 * ln + i] = 1;
          cmd_err(ERR_SPM_UE, SRC_SPM, (8 * ln) / wby * wby,
                  (32'(port) << 16) | 32'((8 * ln % wby) / 8), bus.pol(ERR_SPM_UE), 32'hFF00);
          // the reports of several words leave their banks' error queues in no fixed
          // order (scratchpad chapter, Error reports): the command's first is not known
          if (rmw_ue_cmd == cur_cmd) unsure_cmd_reps();
          rmw_ue_cmd = cur_cmd;
        end
      end else begin
        spm_cw_hist[ln] = spm_cw_err[ln];
        spm_cw_hist_cmd[ln] = cur_cmd;
      end
      spm_cw_err.delete(ln);
    end
  endfunction

  // The B responses of a store row of nbytes to external e0 (a DMA store row or a band
  // store row): a B with SLVERR/DECERR aborts the command (WR_BUS, burst address, info
  // {STORE, BRESP}); a withheld B past WDOG_WR aborts it with TIMEOUT. ab_at and done as
  // for load_row.
  function void store_bursts(longint unsigned e0, longint nbytes, longint ab_at,
                             inout longint done);
    int nby = cfg.WORD_BITS / 8;
    longint unsigned e1 = e0 + nbytes;
    ri_bus_faults::burst_s bl[$];
    bus.split(e0, nbytes, bl);
    foreach (bl[k]) begin
      int ru = bus.match(1, AXI_ID_STORE, bl[k].addr);
      int ho = bus.hold_outcome(ru, 1);
      longint unsigned lo = (bl[k].addr > e0) ? bl[k].addr : e0;
      longint unsigned hi = bl[k].addr + (bl[k].len + 1) * nby;
      bit [1:0] bresp;
      if (hi > e1) hi = e1;
      bresp = bus.wr_resp(ru, lo, longint'(hi - lo));
      if (ab_at >= 0 && !ce_abort && done + longint'(hi - lo) > ab_at) sw_abort_now();
      done += longint'(hi - lo);
      if (bresp != 0)
        cmd_err(ERR_WR_BUS, SRC_DMA, bl[k].addr, 32'((AXI_ID_STORE << 4) | bresp), 1);
      if (ho != ri_bus_faults::HOLD_NONE && !ce_abort)
        dma_timeout(bl[k].addr, 1, AXI_ID_STORE, ho);
    end
  endfunction

  // AXI ID of burst n (from 0) of a load task: the load path alternates from LOAD0 at
  // every task (its channel select is cleared when the task ends: DMA engine chapter,
  // Load path).
  static function int load_id(int n);
    return (n % 2 == 0) ? AXI_ID_LOAD0 : AXI_ID_LOAD1;
  endfunction

  // A withheld load or store response past its watchdog limit (ri_bus_faults::
  // hold_outcome ho): TIMEOUT of the burst (ID id), and HUNG when the abort drain passes
  // DRAIN_LIMIT.
  function void dma_timeout(longint unsigned ba, bit wr, int id, int ho);
    cmd_err(ERR_TIMEOUT, SRC_AXI, ba, 32'(wr) << 8 | 32'(id << 4), 1, 0, 0);
    // bursts of the same ID issued behind the withheld one wait for it and may time out
    // in turn
    elog.report(ERR_TIMEOUT, SRC_AXI, 0, 0, cur_cmd, cur_tag, 0, '1, 1, 0);
    if (ho == ri_bus_faults::HOLD_HUNG) begin
      elog.report(ERR_HUNG, -1, 0, 0, cur_cmd, -1, 1, '1, 1);
      ce_hung = 1;
    end
  endfunction

  // CTRL.SW_ABORT reaches the executing command.
  function void sw_abort_now();
    cmd_err(ERR_SW_ABORT, SRC_CP, 0, 0, 1);
  endfunction

  // Reports of the executing command so far: their order is not fixed.
  function void unsure_cmd_reps();
    foreach (elog.reps[i]) if (elog.reps[i].cmd == cur_cmd) elog.reps[i].sure = 0;
  endfunction

  // Record of an aborted command: status ABORTED with its first error (which may be an
  // earlier data error); the statistics so far are not predicted.
  function void abort_rec(inout cpl_rec_t r, inout ri_exp_cpl_s c);
    r.status = CPL_ABORTED;
    r.err_class = 8'(ce_cls);
    r.err_info = ce_info;
    r.err_addr_lo = ce_addr[31:0];
    r.err_addr_hi = ce_addr[39:32];
    r.poison_count = 0;
    c.check_detail = 1;
    c.check_class = 1;
    c.info_dc = ce_info_dc;
    c.addr_dc = ce_addr_dc;
  endfunction

  // The scratchpad bytes of an aborted load may or may not have been written.
  function void dma_undef(ri_dma_op op);
    for (int pl = 0; pl < op.planes; pl++)
      for (int rw = 0; rw < op.rows; rw++) begin
        longint s0 = op.spm_addr + pl * op.spm_plane_stride + rw * op.spm_row_stride;
        for (longint a = s0; a < s0 + op.row_bytes && a < cfg.SPM_BYTES; a++) spm_def[a] = 0;
      end
  endfunction

  // Whether DMA store op reads scratchpad lane ln.
  function bit store_reads(ri_dma_op op, longint ln);
    for (int pl = 0; pl < op.planes; pl++)
      for (int rw = 0; rw < op.rows; rw++) begin
        longint s0 = op.spm_addr + pl * op.spm_plane_stride + rw * op.spm_row_stride;
        if (8 * ln + 8 > s0 && 8 * ln < s0 + op.row_bytes) return 1;
      end
    return 0;
  endfunction

  // The external bytes command cmd writes (not its record) may or may not be written; a
  // byte it does write must have the model's value and poison.
  function void outputs_maybe(int cmd);
    longint unsigned a[$];
    foreach (exp_wr_cmd[x]) if (exp_wr_cmd[x] == cmd) a.push_back(x);
    foreach (a[i]) begin
      exp_maybe[a[i]] = 1;
      exp_part_v[a[i]] = exp_wr[a[i]];
      exp_part_p[a[i]] = exp_wr_pois[a[i]];
      exp_part_cmd[a[i]] = cmd;
      exp_wr.delete(a[i]);
      exp_wr_cmd.delete(a[i]);
      exp_wr_pois.delete(a[i]);
      exp_dontcare.delete(a[i]);
    end
  endfunction

  // Poison of the scratchpad lane holding byte a (one poison bit per 64-bit sub-word).
  function bit spm_lane_pois(longint a);
    longint l = a & ~longint'(7);
    for (int i = 0; i < 8; i++) if (spm_pois[l + i]) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------- compute
  // Input element k of output pixel (oy, ox) for the im2col window: padding positions
  // read pad_value; returns the scratchpad address in a (-1 for padding). INT8 elements
  // in v[7:0] (sign in v[15:8]), BF16 elements in v[15:0].
  function void x_elem(ri_layer l, int oy, int ox, int k, output byte v, output bit p,
                       output longint a);
    bit [15:0] v16;
    x_elem16(l, oy, ox, k, v16, p, a);
    v = byte'(v16[7:0]);
  endfunction

  function void x_elem16(ri_layer l, int oy, int ox, int k, output bit [15:0] v,
                         output bit p, output longint a);
    int tap = k / l.cp();
    int ci = k % l.cp();
    int ky = tap / l.kw;
    int kx = tap % l.kw;
    int iy = oy * l.stride - l.pad_top + ky * l.dil;
    int ix = ox * l.stride - l.pad_left + kx * l.dil;
    if (iy < 0 || ix < 0 || iy >= l.in_h || ix >= l.in_w) begin
      v = l.dtype ? 16'(l.pad_value) : {8'h0, 8'(l.pad_value)};
      p = 0;
      a = -1;
      return;
    end
    a = l.in_base + longint'(iy) * l.in_row_pitch + longint'(ix) * l.in_pix_pitch +
        ci * l.ein();
    rd_elem(a, l.ein(), v, p);
  endfunction

  // Element of e bytes (1 or 2, little-endian) at a with the poison of its lanes.
  function void rd_elem(longint a, int e, output bit [15:0] v, output bit p);
    if (spm_pdc.num() != 0 && (spm_pdc.exists(a >> 3) || spm_pdc.exists((a + e - 1) >> 3)))
      ri_log::error($sformatf("stimulus error: compute read of lane %0h, poison not predicted",
                              a));
    v = {8'h0, spm[a]};
    p = spm_lane_pois(a);
    if (e == 2) begin
      v[15:8] = spm[a + 1];
      p |= spm_lane_pois(a + 1);
      st_bclass[ri_fp::bclass(v)] = 1;
    end
  endfunction

  function bit range_pois(longint a, int n);
    for (int i = 0; i < n; i++) if (spm_pois[a + i]) return 1'b1;
    return 1'b0;
  endfunction

  function void exec_compute(bit [DESC_BITS-1:0] d, int cmd, inout cpl_rec_t r,
                             inout ri_exp_cpl_s c);
    ri_layer l = new();
    ri_tile_s tiles[$];
    ri_fmt_err_s ferr;
    int br;
    int kc;
    int ks;
    int nl = cfg.NUM_LANES;
    int np;
    int npg;
    int nslice;
    int wch;
    int acc[];
    bit accp[];
    // INT4 weights: group partials (INT32 or binary32), their poison and presence; acc
    // and accp hold the running sums A and their poison
    int pacc[];
    bit paccp[];
    bit pres[];
    int ng = 1;
    longint nnz = 0;
    int nb;
    int pgi = 0;
    int pcount = 0;
    int bl_pois = 0;
    int bl_nbst = 0;
    int bl_err_bst = -1;
    longint bl_done = 0;
    bit fpois = 0;
    int wt_ue = 0;  // reports of the decoder's image reads
    l.from_bits(d);
    last_layer = l;
    st_bands = 0;
    st_halo = 0;
    if (!l.check(d, cfg.SPM_BYTES)) begin
      desc_reject(l.dchk_code, l.dchk_word, r, c);
      return;
    end
    ovl_step(l, cmd);
    acc_x_idx = -1;
    // a software abort while the command executes: at its start
    if (sw_abort_at.exists(r.desc_index)) begin
      sw_abort_at.delete(r.desc_index);
      sw_abort_now();
    end
    // the same abort with the previous command in flight: no report of its own
    if (sw_abort_prev.exists(r.desc_index)) begin
      sw_abort_prev.delete(r.desc_index);
      ce_cls = ERR_SW_ABORT;
      ce_abort = 1;
    end
    // an armed FIFO shot on a compute storage: taken by the command's first write of it
    if (l.ext_io)
      fifo_unpredicted(ri_fifo_par::writes(fifo_inj_id, ri_fifo_par::K_LOAD) ||
                       ri_fifo_par::writes(fifo_inj_id, ri_fifo_par::K_STORE) ||
                       ri_fifo_par::writes(fifo_inj_id, ri_fifo_par::K_AXI_WR),
                       "the band transfers of a compute command");
    sc_q_pois = 0;
    if (fifo_shot(ri_fifo_par::K_COMPUTE, l.residual_en, l.act == ACT_PWL, l.wt_int4) ||
        fifo_mid_take(ri_fifo_par::K_COMPUTE, l.residual_en, l.act == ACT_PWL, l.wt_int4))
    begin
      fpois = fifo_cmd_err();
      // IDs 29 and 30, data field, between commands: the command's first scale record
      // leaves the decoder's queue (29) or is taken from the scheduler's buffer (30)
      // poisoned, which the model follows exactly (int4_fold)
      if (fpois && (fifo_o.id == FID_WSD_SCQ || fifo_o.id == FID_BSCH_SCB) &&
          fifo_o.field == 0 && !fifo_mid_hit) begin
        fpois = 0;
        sc_q_pois = 1;
      end
    end

    cur_groups = 0;
    cmd_groups[cmd] = 0;
    // a K-slice is WIN_CH bytes per pixel: WIN_CH/4 INT8 or WIN_CH/8 BF16 tile columns,
    // with INT4 weights at most G/4 (the window fill is unchanged)
    wch = cfg.WIN_CH / l.ein();
    ks = l.ks_cols(cfg.WIN_CH);
    br = l.br();
    kc = l.kc();
    np = l.pixels();
    npg = (np + nl - 1) / nl;
    nslice = (kc + ks - 1) / ks;
    // weight image: pointers, headers and column indices must be defined scratchpad
    spm_check_range(l.wt_base, ri_bbcsr::val_off(br, l.wt_tiles) + l.wt_val_bytes,
                    "weight image");
    spm_check_range(l.param_base, 16 * l.out_c, "parameters");
    // INT4: the decoder reads the record of every (block row, group)
    if (l.wt_int4) begin
      ng = l.ngroups();
      for (int b = 0; b < br; b++)
        for (int g = 0; g < ng; g++) spm_check_range(l.scale_rec(b, g), 8, "scale table");
    end
    // the decoder's reads of image words with an uncorrectable sub-word: reported, and
    // poisoned before the tiles take their values' poison
    wt_ue = wt_reads(l, br, kc, ks, nslice);
    ri_bbcsr::decode(spm, spm_pois, l.wt_base, br, kc, l.wt_tiles, l.wt_val_bytes,
                     tiles, ferr, l.dtype, l.wt_int4);
    if (ferr.fail) begin
      cmd_err(ERR_FORMAT, SRC_WSD, ferr.addr, {16'(ferr.brow), 12'(ferr.tpos), 4'(ferr.check)},
              1);
      abort_rec(r, c);
      // outputs of an aborted layer are not defined (band streaming: the buffers)
      if (l.ext_io) mark_bufs_undefined(l);
      else mark_out_dontcare(l, cmd);
      return;
    end
    foreach (tiles[i]) nnz += tiles[i].count;
    st_bclass.delete();
    st_f8_in.delete();
    st_f8_grp.delete();
    st_f8_adj = 0;
    if (l.dtype == DT_BF16)
      foreach (tiles[i]) for (int j = 0; j < tiles[i].count; j++)
        st_bclass[ri_fp::bclass(tiles[i].bvals[j])] = 1;
    st_tiles = tiles.size();
    st_nnz = int'(nnz);
    st_groups = 0;
    st_split = 0;
    st_marker_jobs = 0;
    st_empty_brows = 0;
    st_bf_adj = 0;
    st_bf_pairs = 0;
    for (int b = 0; b < br; b++) begin
      bit any = 0;
      foreach (tiles[i]) if (tiles[i].brow == b) any = 1;
      if (!any) st_empty_brows++;
    end
    acc = new[l.out_c * np];
    accp = new[l.out_c * np];
    // INT32 zero, or binary32 +0.0: the first update adds to it
    foreach (acc[i]) begin
      acc[i] = 0;
      accp[i] = 0;
    end
    if (l.wt_int4) begin
      pacc = new[l.out_c * np];
      paccp = new[l.out_c * np];
      pres = new[l.out_c * np];
      foreach (pacc[i]) begin
        pacc[i] = 0;
        paccp[i] = 0;
        pres[i] = 0;
      end
      // an armed accumulator injection lands in a partial or a sum word
      if (acc_inj_armed) int4_acc_inject(l, tiles, ks, nslice, np, accp);
    end
    // A resident command is one band of every output pixel with the layer's bases; a
    // band-streaming command runs, band after band, the load of the band's input rows
    // into input buffer n mod 2, the loop nest over the band's pixels (window bases
    // IB[b] - r0*in_row_pitch, output base OB[b] - y0*out_row_pitch) and the store of
    // output buffer n mod 2. Run in this order, the stages leave the scratchpad as the
    // overlapped stages do: each stage only touches its own buffer, and the barriers
    // order the accesses to one buffer.
    nb = l.ext_io ? l.n_bands() : 1;
    post_begin(l);
    last_nz_macs = 0;
    for (int n = 0; n < nb; n++) begin
      ri_layer lb;
      int p_lo;
      int p_hi;
      int bnp;
      int bnpg;
      bit lane_p[longint unsigned];
      int nwr;
      lane_p.delete();
      lb = l;
      p_lo = 0;
      p_hi = np;
      if (l.ext_io) begin
        band_load(l, n, bl_pois, bl_nbst, bl_err_bst, bl_done);
        lb = new();
        lb.from_bits(d);
        lb.in_base = int'(l.ib(n % 2) - longint'(l.band_r0(n)) * l.in_row_pitch);
        lb.out_base = int'(l.ob(n % 2) - longint'(l.band_y0(n)) * l.out_row_pitch);
        p_lo = l.band_y0(n) * l.out_w;
        p_hi = p_lo + l.band_nrows(n) * l.out_w;
      end
      bnp = p_hi - p_lo;
      bnpg = (bnp + nl - 1) / nl;
      // input lanes read by the window must be defined
      for (int p = p_lo; p < p_hi; p++)
        for (int tap = 0; tap < l.kh * l.kw; tap++) begin
          bit [15:0] v;
          bit pz;
          longint a;
          x_elem16(lb, p / l.out_w, p % l.out_w, tap * l.cp(), v, pz, a);
          if (a >= 0) begin
            spm_check_range(a, l.cp() * l.ein(), "activations");
            // the window fill's reads: a corrected word counts, an uncorrectable one is
            // reported (requester WIN) and poisons what the window takes from it
            void'(spm_read_words(a, l.cp() * l.ein(), SPM_P_WIN));
          end
        end
      // loop nest: pixel groups (never across bands) x K-slices x block rows, groups in
      // stream order; pgi counts pixel groups over the command (statistics of the first)
      for (int g = 0; g < bnpg; g++) begin
        int p0 = p_lo + g * nl;
        int pn = (p_hi - p0 < nl) ? p_hi - p0 : nl;
        for (int s = 0; s < nslice; s++) begin
          int kc0 = s * ks;
          bit job_has_group = 0;
          // INT4: the slice's weight group, and whether it ends the group
          int grp = (s * ks * 4) / l.gsize();
          bit gend = l.wt_int4 && ((((s + 1) * ks * 4) % l.gsize()) == 0 || s == nslice - 1);
          int dlo = 0;
          int dhi = br - 1;
          bit [15:0] xv[][];
          bit xp[][];
          if (gend) int4_job_rows(l, s, ks, nslice, dlo, dhi);
          xv = new[pn];
          xp = new[pn];
          for (int q = 0; q < pn; q++) begin
            int oy = (p0 + q) / l.out_w;
            int ox = (p0 + q) % l.out_w;
            xv[q] = new[wch];
            xp[q] = new[wch];
            for (int j = 0; j < wch; j++) begin
              longint a;
              if (4 * kc0 + j < l.kdim())
                x_elem16(lb, oy, ox, 4 * kc0 + j, xv[q][j], xp[q][j], a);
              else begin
                xv[q][j] = 0;
                xp[q][j] = 0;
              end
            end
          end
          for (int b = 0; b < br; b++) begin
            ri_tile_s seg[$];
            ri_slot_groups::segment(tiles, b, kc0, ks, seg);
            if (l.wt_int4) begin
              bit qp = 0;
              if (seg.size() != 0) begin
                job_has_group = 1;
                int4_segment(l, seg, b, kc0, pgi, p0, pn, np, xv, xp, pacc, paccp, pres);
              end else if (gend && b >= dlo && b <= dhi) begin
                // a null tile closes the block row's group: one group without valid slots
                cur_groups++;
                if (pgi == 0) st_groups++;
              end
              // a group-end segment (tiles or a null tile) reads its scale record on the
              // metadata port and pushes it into the scale-record queue (ID 29)
              if (gend && (seg.size() != 0 || (b >= dlo && b <= dhi))) begin
                scale_read(l, b, grp);
                qp = sc_q_pois;
                sc_q_pois = 0;
              end
              if (gend) int4_fold(l, b, grp, p0, pn, np, pacc, paccp, pres, acc, accp, qp);
              continue;
            end
            if (seg.size() == 0) continue;
            job_has_group = 1;
            if (acc_inj_armed && pgi == 0) acc_inject_at(l, seg, b, p0, np, accp);
            if (l.fp8) fp8_segment(l, seg, b, kc0, pgi, p0, pn, np, xv, xp, acc, accp);
            else if (l.dtype == DT_INT8)
              int8_segment(l, seg, b, kc0, pgi, p0, pn, np, xv, xp, acc, accp);
            else bf16_segment(l, seg, b, kc0, pgi, p0, pn, np, xv, xp, acc, accp);
          end
          if (!job_has_group && pgi == 0) st_marker_jobs++;
        end
        pgi++;
      end
      last_nz_macs += longint'(bnpg) * nnz * nl;
      post_rows(lb, acc, accp, p_lo, p_hi, lane_p, nwr);
      // poisoned lanes of the post-processor's writes, band by band (a band rewrites the
      // lanes of an output buffer with the data of other pixels)
      pcount += pc_per_write ? nwr : lane_p.num();
      if (l.ext_io) band_store(l, n, cmd);
    end
    st_bands = nb;
    st_halo = l.ext_io ? l.halo() : 0;
    r.nz_macs_lo = last_nz_macs[31:0];
    r.nz_macs_hi = last_nz_macs[63:32];
    if (fd_dump != 0 && !l.ext_io && !l.fp8 &&
        longint'(np) * l.out_c * l.kdim() <= dump_max_macs)
      dump(l, tiles, acc);
    if (fd_dump8 != 0 && l.fp8 && !l.ext_io &&
        longint'(np) * l.out_c * l.kdim() <= dump_max_macs)
      dump_fp8(l, tiles, acc);
    if (l.wt_int4) st_int4_layers++;
    if (l.fp8) st_fp8_layers++;
    cmd_groups[cmd] = cur_groups;
    // the decoder's reports against the window's and the post-processor's: in no fixed
    // order
    if (wt_ue > 0) begin
      int nrep = 0;
      foreach (elog.reps[i]) if (elog.reps[i].cmd == cur_cmd) nrep++;
      if (nrep > wt_ue) unsure_cmd_reps();
    end
    if (ce_abort) begin
      abort_rec(r, c);
      if (l.ext_io) mark_bufs_undefined(l);
      else mark_out_dontcare(l, cmd);
      outputs_maybe(cmd);
      return;
    end
    post_end(pcount, ce_cls, r, c);
    if (fpois) begin
      // which outputs the data-field error poisons is not predicted; one at least
      if (l.ext_io) ri_log::error("stimulus error: FIFO data error in band streaming");
      else mark_out_pdc(l, cmd, !fifo_mid_hit);
      c.pc_dc = 1;
    end
  endfunction

  // The output lanes of resident command l: poison not predicted, with sure at least one
  // poisoned.
  function void mark_out_pdc(ri_layer l, int cmd, bit sure = 1);
    for (int p = 0; p < l.pixels(); p++) begin
      longint oa = l.out_base + longint'(p / l.out_w) * l.out_row_pitch +
                   longint'(p % l.out_w) * l.out_pix_pitch;
      pdc_mark(oa, oa + l.out_c * l.eout(), cmd, sure);
    end
  endfunction

  // Band streaming, load of band n (dataflow chapter, Band streaming): input rows r0 ..
  // r1-1 from ext_in + r*in_row_pitch, in_w*in_pix_pitch bytes each, into input buffer
  // n mod 2 at (r - r0)*in_row_pitch. Poison, bus errors, timeouts and ERR_POLICY as for
  // a DMA load row (load_row).
  function void band_load(ri_layer l, int n, inout int npois, inout int nbst,
                          inout int err_bst, inout longint done);
    int r0 = l.band_r0(n);
    int r1 = l.band_r1(n);
    longint sb = l.ib(n % 2);
    int nbytes = l.in_w * l.in_pix_pitch;
    // each band's load is a task of its own: its bursts start again at LOAD0, and the
    // reports of an earlier band's task all come before this one's first AR
    nbst = 0;
    err_bst = -1;
    for (int y = r0; y < r1; y++) begin
      longint e0 = (l.ext_in + longint'(y) * l.in_row_pitch) & 40'hFF_FFFF_FFFF;
      longint s0 = sb + longint'(y - r0) * l.in_row_pitch;
      load_row(e0, s0, nbytes, -1, npois, nbst, err_bst, done);
    end
  endfunction

  // Band streaming, store of band n: its rows from output buffer n mod 2, the
  // out_w*out_pix_pitch bytes of each, to ext_out + y*out_row_pitch (the bytes between
  // rows are not written). WPOISON is per 64-bit lane of the bus: a lane is poisoned when
  // any of its bytes written by the row came from a poisoned scratchpad lane.
  longint bst_done;
  function void band_store(ri_layer l, int n, int cmd);
    int y0 = l.band_y0(n);
    longint sb = l.ob(n % 2);
    int nbytes = l.out_w * l.out_pix_pitch;
    for (int y = y0; y < y0 + l.band_nrows(n); y++) begin
      longint e0 = (l.ext_out + longint'(y) * l.out_row_pitch) & 40'hFF_FFFF_FFFF;
      longint s0 = sb + longint'(y - y0) * l.out_row_pitch;
      bit elp[longint unsigned];
      elp.delete();
      spm_check_range(s0, nbytes, "band store");
      void'(spm_read_words(s0, nbytes, SPM_P_DMA_RD));
      for (int i = 0; i < nbytes; i++)
        if (spm_lane_pois(s0 + i)) elp[((e0 + i) & 40'hFF_FFFF_FFFF) >> 3] = 1;
      for (int i = 0; i < nbytes; i++) begin
        longint unsigned e = (e0 + i) & 40'hFF_FFFF_FFFF;
        put_ext(e, spm[s0 + i], elp.exists(e >> 3), cmd);
        if (spm_vx.exists(s0 + i)) exp_dontcare[e] = 1;
      end
      store_bursts(e0, nbytes, -1, bst_done);
    end
  endfunction

  // One INT8 segment: slot groups, each slot adds value x window[column] into the INT32
  // accumulator of its row tag (wrapping).
  function void int8_segment(ri_layer l, const ref ri_tile_s seg[$], input int b,
                             input int kc0, input int g, input int p0, input int pn,
                             input int np, const ref bit [15:0] xv[][],
                             const ref bit xp[][], ref int acc[], ref bit accp[]);
    ri_slot_s grp[$][$];
    int nsplit;
    ri_slot_groups::groups(seg, cfg.NUM_SLOTS, kc0, grp, nsplit);
    cur_groups += grp.size();
    if (g == 0) begin
      st_groups += grp.size();
      st_split += nsplit;
    end
    foreach (grp[gi]) begin
      foreach (grp[gi][si]) begin
        ri_slot_s sl = grp[gi][si];
        int m = 4 * b + sl.row;
        if (m >= l.out_c) continue;  // rows beyond M hold zero weights only
        for (int q = 0; q < pn; q++) begin
          acc[m * np + p0 + q] += int'(sl.val) * int'(byte'(xv[q][sl.wcol][7:0]));
          if (sl.pois || xp[q][sl.wcol]) accp[m * np + p0 + q] = 1;
        end
      end
    end
  endfunction

  // One BF16 segment: groups of quads in issue order; each quad gives, per pixel lane,
  // the sum (p0 + p1) + (p2 + p3) of its present positions (an absent position passes
  // the other operand), added into the binary32 accumulator of its row with one fadd.
  function void bf16_segment(ri_layer l, const ref ri_tile_s seg[$], input int b,
                             input int kc0, input int g, input int p0, input int pn,
                             input int np, const ref bit [15:0] xv[][],
                             const ref bit xp[][], ref int acc[], ref bit accp[]);
    ri_quad_s grp[$][$];
    bit pair = (cfg.NUM_SLOTS >= 32);
    ri_slot_groups::bf16_groups(seg, pair, grp);
    cur_groups += grp.size();
    if (g == 0) begin
      st_groups += grp.size();
      foreach (grp[gi]) begin
        if (grp[gi].size() == 2) st_bf_pairs++;
        // the next group updates a row of this one: the scheduler spaces them
        if (gi > 0) foreach (grp[gi][a]) foreach (grp[gi - 1][e])
          if (grp[gi][a].row == grp[gi - 1][e].row) st_bf_adj++;
      end
    end
    foreach (grp[gi]) begin
      foreach (grp[gi][qi]) begin
        ri_quad_s qd = grp[gi][qi];
        int m = 4 * b + qd.row;
        if (m >= l.out_c) continue;
        for (int q = 0; q < pn; q++) begin
          bit [31:0] pr[4];
          bit pp = 0;
          for (int cc = 0; cc < 4; cc++) begin
            int wc = 4 * (qd.col - kc0) + cc;
            if (!qd.present[cc]) continue;
            pr[cc] = ri_fp::bmul(qd.w[cc], xv[q][wc]);
            pp |= qd.wp[cc] | xp[q][wc];
          end
          acc[m * np + p0 + q] = ri_fp::fadd(acc[m * np + p0 + q], quad_sum(qd.present, pr));
          if (pp) accp[m * np + p0 + q] = 1;
        end
      end
    end
  endfunction

  // One FP8 segment (dataflow chapter, Slot grouping (FP8); numerics chapter, FP8): groups
  // of up to four quads of different rows (one at Sensor-hub) in issue order; each quad
  // gives, per pixel lane, (p0 + p1) + (p2 + p3) of its present positions with
  // p = fmul8(weight, activation) in the layer's two formats, added into the binary32
  // accumulator of its row with one fadd, as for BF16.
  function void fp8_segment(ri_layer l, const ref ri_tile_s seg[$], input int b,
                            input int kc0, input int g, input int p0, input int pn,
                            input int np, const ref bit [15:0] xv[][],
                            const ref bit xp[][], ref int acc[], ref bit accp[]);
    ri_quad_s grp[$][$];
    ri_slot_groups::fp8_groups(seg, (cfg.NUM_SLOTS >= 32) ? 4 : 1, grp);
    cur_groups += grp.size();
    if (g == 0) begin
      st_groups += grp.size();
      foreach (grp[gi]) begin
        st_f8_grp[grp[gi].size()] = 1;
        if (gi > 0) foreach (grp[gi][a]) foreach (grp[gi - 1][e])
          if (grp[gi][a].row == grp[gi - 1][e].row) st_f8_adj++;
      end
    end
    foreach (grp[gi]) begin
      foreach (grp[gi][qi]) begin
        ri_quad_s qd = grp[gi][qi];
        int m = 4 * b + qd.row;
        if (m >= l.out_c) continue;
        for (int cc = 0; cc < 4; cc++)
          if (qd.present[cc]) st_f8_in[16 + 8 * l.wt_e5m2 + ri_fp8::fclass(qd.w[cc][7:0],
                                                                          l.wt_e5m2)] = 1;
        for (int q = 0; q < pn; q++) begin
          bit [31:0] pr[4];
          bit pp = 0;
          for (int cc = 0; cc < 4; cc++) begin
            int wc = 4 * (qd.col - kc0) + cc;
            if (!qd.present[cc]) continue;
            pr[cc] = ri_fp8::fmul8(qd.w[cc][7:0], l.wt_e5m2, xv[q][wc][7:0], l.act_e5m2);
            if (g == 0)
              st_f8_in[8 * l.act_e5m2 + ri_fp8::fclass(xv[q][wc][7:0], l.act_e5m2)] = 1;
            pp |= qd.wp[cc] | xp[q][wc];
          end
          acc[m * np + p0 + q] = ri_fp::fadd(acc[m * np + p0 + q], quad_sum(qd.present, pr));
          if (pp) accp[m * np + p0 + q] = 1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------- weight image reads
  // The weight stream decoder's reads of the image words of resident command l, when a
  // word it reads holds an uncorrectable sub-word (weight stream decoder chapter, Cursor
  // scheme and Read scheduling; scratchpad chapter, Error reports). Per output-channel
  // pass (E block rows, E/2 with INT4 weights): the base-table load reads the words of
  // pointers br_base .. br_base + cnt and, after pointer b, the first column of block row
  // b-1 when it has a tile (metadata port); then each segment of the first pixel group
  // (K-slice after K-slice, block row after block row; a segment exists when the row's
  // next tile lies in the K-slice) reads the header words of its first L = min(ks, tiles
  // left in the row) tiles (metadata port), the column words of the L tiles after its
  // first one that exist in the row and the words of its value bytes (value ports).
  // Later pixel groups read the same words. Each word with an uncorrectable sub-word is
  // reported once, at its first read (spm_read_words), and returns poisoned from then on,
  // so the tiles decoded afterwards take that poison per value. The report's port is the
  // metadata port when the first read is the base-table load's or the word is read on
  // the metadata port only; otherwise the metadata and value reads of successive
  // segments overlap and the port is not predicted. Reports of several words leave their
  // banks' error queues in no fixed order. Returns the number of reports.
  function int wt_reads(ri_layer l, int br, int kc, int ks, int nslice);
    int          wby = cfg.WORD_BITS / 8;
    longint      ph = l.wt_base + ri_bbcsr::hdr_off(br);
    longint      pc = l.wt_base + ri_bbcsr::col_off(br, l.wt_tiles);
    longint      pv = l.wt_base + ri_bbcsr::val_off(br, l.wt_tiles);
    longint      w0 = l.wt_base / wby;
    longint      w1 = (pv + l.wt_val_bytes - 1) / wby;
    int          ne = cfg.ACC_BYTES / cfg.ACC_BANKS / (16 * cfg.NUM_LANES) / (l.wt_int4 ? 2 : 1);
    int          eb = l.wt_int4 ? 0 : l.ein();
    bit          any = 0;
    int          nrep = 0;
    ri_tile_s    tl[$];
    ri_fmt_err_s fe;
    longint      ord[$];   // words in the order of their first read
    int          first[longint];  // 0 base-table load, 1 metadata port, 2 value port
    bit          vrd[longint];    // read on a value port
    bit          mrd[longint];    // read on the metadata port
    int          pt[];
    foreach (spm_cw_err[ln])
      if ((8 * ln) / wby >= w0 && (8 * ln) / wby <= w1) begin
        if ($countones(spm_cw_err[ln]) < 2)
          ri_log::error($sformatf({"stimulus error: a corrected sub-word %05h in a weight ",
                                   "image is not predicted"}, 8 * ln));
        any = 1;
      end
    if (!any) return 0;
    ri_bbcsr::decode(spm, spm_pois, l.wt_base, br, kc, l.wt_tiles, l.wt_val_bytes, tl, fe,
                     l.dtype, l.wt_int4);
    if (fe.fail) begin
      ri_log::error({"stimulus error: an uncorrectable word in a weight image that fails a ",
                     "format check is not predicted"});
      return 0;
    end
    pt = new[br + 1];
    for (int b = 0; b <= br; b++) pt[b] = ri_bbcsr::rd32(spm, l.wt_base + 8 * b);
    for (int bb = 0; bb < br; bb += ne) begin
      int cnt = (br - bb < ne) ? br - bb : ne;
      for (int b = bb; b <= bb + cnt; b++) begin
        wt_rd_range(l.wt_base + 8 * b, 8, 0, ord, first, mrd, vrd);
        if (b > bb && pt[b] > pt[b - 1])
          wt_rd_range(pc + 2 * pt[b - 1], 2, 0, ord, first, mrd, vrd);
      end
      for (int s = 0; s < nslice; s++) begin
        int kc0 = s * ks;
        for (int b = bb; b < bb + cnt; b++) begin
          int cur = -1;
          int last = -1;
          int nl;
          longint v0;
          longint v1;
          foreach (tl[i]) if (tl[i].brow == b && tl[i].col >= kc0 && tl[i].col < kc0 + ks) begin
            if (cur < 0) cur = i;
            last = i;
          end
          if (cur < 0) continue;
          // tl holds the tiles in image order, so index i is tile index i of the image
          nl = (pt[b + 1] - cur < ks) ? pt[b + 1] - cur : ks;
          wt_rd_range(ph + 4 * cur, 4 * nl, 1, ord, first, mrd, vrd);
          if (cur + 1 < pt[b + 1]) begin
            int ce = (cur + nl + 1 < pt[b + 1]) ? cur + nl + 1 : pt[b + 1];
            wt_rd_range(pc + 2 * (cur + 1), 2 * (ce - cur - 1), 2, ord, first, mrd, vrd);
          end
          v0 = pv + tl[cur].val_off;
          v1 = pv + tl[last].val_off + ((eb == 0) ? (tl[last].count + 1) / 2 :
                                        eb * tl[last].count);
          wt_rd_range(v0, v1 - v0, 2, ord, first, mrd, vrd);
        end
      end
    end
    foreach (ord[i]) begin
      longint w = ord[i];
      bit meta_only = mrd.exists(w) && !vrd.exists(w);
      bit known = first[w] == 0 || meta_only;
      nrep += spm_read_words(w * wby, wby, known ? SPM_P_WMETA : SPM_P_WVAL0, !known);
    end
    if (nrep > 1) unsure_cmd_reps();
    return nrep;
  endfunction

  // The words holding bytes [a, a + n), read by kind k (0 base-table load, 1 metadata
  // port, 2 value port), appended in read order.
  function void wt_rd_range(longint a, longint n, int k, ref longint ord[$],
                            ref int first[longint], ref bit mrd[longint], ref bit vrd[longint]);
    int wby = cfg.WORD_BITS / 8;
    if (n <= 0) return;
    for (longint w = a / wby; w <= (a + n - 1) / wby; w++) begin
      if (!first.exists(w)) begin
        first[w] = k;
        ord.push_back(w);
      end
      if (k == 2) vrd[w] = 1;
      else mrd[w] = 1;
    end
  endfunction

  // ---------------------------------------------------------------- INT4 weights
  // The scale record (b, grp) read by a group-end segment: the decoder reads the whole
  // scratchpad word that holds it on the metadata port (weight stream decoder chapter,
  // Scale reads), so a corrected sub-word of the word counts in CE_SPM and an
  // uncorrectable one is reported once (SPM_UE, source SPM, the word's byte address,
  // info[19:16] SPM_P_WMETA, [7:0] the lowest uncorrectable sub-word) and written back
  // poisoned; the record takes the poison of its own sub-word (int4_fold), its scales the
  // data as stored. Every group-end segment of every pixel group reads its record; only
  // the first read of the word meets the error.
  function void scale_read(ri_layer l, int b, int grp);
    if (spm_cw_err.num() == 0) return;
    void'(spm_read_words(l.scale_rec(b, grp), 8, SPM_P_WMETA));
  endfunction

  // One slot group of an INT4 command's group stream (int4_acc_inject): its entry, whether
  // it ends the weight group, the partial rows it writes to the RAM and the sum rows it
  // writes (a fold of the present rows).
  typedef struct {
    int       b;
    bit       gend;
    bit [3:0] prow;
    bit [3:0] srow;
  } grp4_s;

  // INT4 weights and an armed accumulator injection (INJ_CTRL target 2, accumulator
  // chapter, ECC, errors and injection (INT4)): the next entry write that writes word 0
  // (row 0, lane 0) takes it, either a partial write of a group without gend (W4A8:
  // every such group writes all four rows, as INT8 groups do, and the RTL's row mask is
  // all rows; W4A16: a group with a quad of row 0; a gend group's emptying writes no
  // word) or the sum write of a fold whose row 0 is present. The model walks the slot
  // groups of the first pixel group in stream order (marker groups left out, so its
  // distances are lower bounds of the issue distances in cycles):
  // * the first group that writes row 0 is a partial write: it takes the shot, since every
  //   later write is later;
  // * it is a fold: a partial write of a group up to dPS - 1 groups later (dPS = 6 W4A8,
  //   5 W4A16: the sum write is 10 / 12 cycles after the port cycle, the partial write 4 /
  //   7) may come first: not predicted; else the sum write takes it (a sum write and a
  //   partial write in one cycle: the sum write's).
  // The word is then read by the next group of its entry that reads row 0 (partial: the
  // next group with row-0 products or the gend group, which reads every row; sum: the next
  // fold of the entry with row 0 present, or the drain). A read at an issue distance of
  // less than 5 (W4A8 partials) or 6 (W4A16 partials, sums) may take the clean forwarded
  // value instead of the RAM word: not predicted. Otherwise one flipped bit is corrected
  // and counted (CE_ACC); two are reported (ACC_UE, source ACC, the entry's physical
  // address not predicted, word 0, the syndrome not predicted) and poison the partial or
  // the sum, so output channel 4b of the first pixel is poisoned and its value not
  // predicted. A case the model cannot decide is a stimulus error.
  function void int4_acc_inject(ri_layer l, const ref ri_tile_s tiles[$], input int ks,
                                input int nslice, input int np, ref bit accp[]);
    grp4_s    gl[$];
    bit [3:0] prs[int];
    bit       a8 = (l.dtype == DT_INT8);
    int       d_ps = a8 ? 6 : 5;
    int       d_fp = a8 ? 5 : 6;
    int       d_fs = 6;
    int       ist = -1;
    int       rd = -1;
    int       m;
    for (int s = 0; s < nslice; s++) begin
      int kc0 = s * ks;
      bit gend = ((((s + 1) * ks * 4) % l.gsize()) == 0 || s == nslice - 1);
      int dlo;
      int dhi;
      int_job_rows_all(l, s, ks, nslice, gend, dlo, dhi);
      for (int b = 0; b < l.br(); b++) begin
        ri_tile_s seg[$];
        bit [3:0] rows[$];
        if (!prs.exists(b)) prs[b] = 0;
        ri_slot_groups::segment(tiles, b, kc0, ks, seg);
        if (seg.size() != 0) begin
          if (a8) begin
            ri_slot_s grp[$][$];
            int nsplit;
            ri_slot_groups::groups(seg, cfg.NUM_SLOTS, kc0, grp, nsplit);
            foreach (grp[gi]) rows.push_back(4'hF);
          end else begin
            ri_quad_s qg[$][$];
            ri_slot_groups::bf16_groups(seg, cfg.NUM_SLOTS >= 32, qg);
            foreach (qg[gi]) begin
              bit [3:0] r = 0;
              foreach (qg[gi][qi]) r[qg[gi][qi].row] = 1;
              rows.push_back(r);
            end
          end
          foreach (rows[gi]) begin
            if (gend && gi == rows.size() - 1) begin
              gl.push_back('{b: b, gend: 1, prow: 0, srow: prs[b] | rows[gi]});
              prs[b] = 0;
            end else begin
              gl.push_back('{b: b, gend: 0, prow: rows[gi], srow: 0});
              prs[b] |= rows[gi];
            end
          end
        end else if (gend && b >= dlo && b <= dhi) begin
          gl.push_back('{b: b, gend: 1, prow: 0, srow: prs[b]});
          prs[b] = 0;
        end
      end
    end
    foreach (gl[i])
      if (ist < 0 && (gl[i].prow[0] || gl[i].srow[0])) ist = i;
    if (ist < 0) return;  // no write of word 0: the shot stays armed
    acc_inj_armed = 0;
    m = 4 * gl[ist].b;
    if (!gl[ist].gend) begin
      for (int k = ist + 1; k < gl.size() && rd < 0; k++)
        if (gl[k].b == gl[ist].b && (gl[k].gend || gl[k].prow[0])) rd = k;
      if (rd < 0 || rd - ist < d_fp) begin
        ri_log::error($sformatf({"stimulus error: INT4 accumulator injection in the partial ",
                                 "of block row %0d, read again %0d groups later: a forwarded ",
                                 "value may hide it (not predicted)"}, gl[ist].b, rd - ist));
        return;
      end
    end else begin
      // the next pixel group (another bank) repeats the stream
      for (int j = ist + 1; j < ist + d_ps; j++)
        if ((j < gl.size() && gl[j].prow[0]) ||
            (j >= gl.size() && np > cfg.NUM_LANES && gl[(j - gl.size()) % gl.size()].prow[0]))
        begin
          ri_log::error($sformatf({"stimulus error: INT4 accumulator injection: the fold of ",
                                   "block row %0d and a partial write %0d groups later may ",
                                   "take it (not predicted)"}, gl[ist].b, j - ist));
          return;
        end
      for (int k = ist + 1; k < gl.size() && rd < 0; k++)
        if (gl[k].b == gl[ist].b && gl[k].gend && gl[k].srow[0]) rd = k;
      if (rd >= 0 && rd - ist < d_fs) begin
        ri_log::error($sformatf({"stimulus error: INT4 accumulator injection in the sum of ",
                                 "block row %0d, folded again %0d groups later: a forwarded ",
                                 "sum may hide it (not predicted)"}, gl[ist].b, rd - ist));
        return;
      end
    end
    if ($countones(acc_inj_mask) == 1) begin
      if (ce_acc != 32'hFFFF_FFFF) ce_acc++;
      if (ce_thresh != 0 && ce_acc >= ce_thresh) elog.ev_ce = 1;
      return;
    end
    if (fifo_inj_armed && fifo_inj_id == 15)
      ri_log::error("stimulus error: FIFO 15 shot with an accumulator report is not predicted");
    cmd_err(ERR_ACC_UE, SRC_ACC, 0, 0, bus.pol(ERR_ACC_UE), 32'h1_FF00, 1);
    if (m < l.out_c) begin
      accp[m * np] = 1;
      acc_x_idx = m * np;
    end
  endfunction

  // Block rows of the group-end job of K-slice s (int4_job_rows), for a K-slice that ends
  // a weight group; every block row otherwise (unused).
  function void int_job_rows_all(ri_layer l, int s, int ks, int nslice, bit gend,
                                 output int lo, output int hi);
    lo = 0;
    hi = l.br() - 1;
    if (gend) int4_job_rows(l, s, ks, nslice, lo, hi);
  endfunction

  // One segment of an INT4 layer (numerics chapter, INT4 weights): the nibbles entered
  // the array as INT8 values (W4A8: int8_segment into the INT32 partials) or as exact
  // BF16 values (W4A16: bf16_segment into the binary32 partials, quad sums in stream
  // order). Presence: W4A8 writes all four rows of the entry; W4A16 the rows of the
  // segment's quads. A stored zero nibble is a stored value, so it writes its partial.
  function void int4_segment(ri_layer l, const ref ri_tile_s seg[$], input int b,
                             input int kc0, input int g, input int p0, input int pn,
                             input int np, const ref bit [15:0] xv[][],
                             const ref bit xp[][], ref int pacc[], ref bit paccp[],
                             ref bit pres[]);
    bit [3:0] rows = 0;
    if (l.dtype == DT_INT8) begin
      int8_segment(l, seg, b, kc0, g, p0, pn, np, xv, xp, pacc, paccp);
      rows = 4'hF;
    end else begin
      bf16_segment(l, seg, b, kc0, g, p0, pn, np, xv, xp, pacc, paccp);
      foreach (seg[t])
        for (int r = 0; r < 4; r++) if (seg[t].pattern[15-4*r -: 4] != 0) rows[r] = 1;
    end
    for (int r = 0; r < 4; r++) begin
      int m = 4 * b + r;
      if (!rows[r] || m >= l.out_c) continue;
      for (int q = 0; q < pn; q++) pres[m * np + p0 + q] = 1;
    end
  endfunction

  // The end of weight group grp for block row b and the pixels p0 .. p0+pn-1: every
  // present partial P of the entry folds, t = smul(P, s) with the BF16 scale of its
  // channel from the scale record (b, grp), A = fadd(A, t), and P empties. A poisoned
  // partial or scale record poisons t, a poisoned t poisons A; a record of a partial that
  // is not present poisons nothing. A partial that is not present leaves A as it is.
  // qp: the record left the scale-record queue poisoned (a data-field parity error, ID 29).
  function void int4_fold(ri_layer l, int b, int grp, int p0, int pn, int np, ref int pacc[],
                          ref bit paccp[], ref bit pres[], ref int acc[], ref bit accp[],
                          input bit qp = 0);
    longint ra = l.scale_rec(b, grp);
    bit sp = spm_lane_pois(ra) | qp;
    for (int r = 0; r < 4; r++) begin
      int m = 4 * b + r;
      bit [15:0] sc = ri_bbcsr::rd16(spm, ra + 2 * r);
      if (m >= l.out_c) continue;
      for (int q = 0; q < pn; q++) begin
        int i = m * np + p0 + q;
        bit [31:0] t;
        if (!pres[i]) continue;
        t = (l.dtype == DT_INT8) ? ri_fp::smul_i(pacc[i], sc) : ri_fp::smul_f(pacc[i], sc);
        acc[i] = ri_fp::fadd(acc[i], t);
        if (paccp[i] || sp) accp[i] = 1;
        st_sclass[ri_fp::bclass(sc)] = 1;
        st_folds++;
        pacc[i] = 0;
        paccp[i] = 0;
        pres[i] = 0;
      end
    end
  endfunction

  // Block rows streamed by the group-end job of K-slice s (dataflow chapter, Loop nest
  // INT4 paragraph): all of them, or for a depthwise layer the union of the block-row
  // ranges of the K-slices of its group (a K-slice inside one tap covers the block rows of
  // its channels, one spanning taps all of them). Used for the null-tile statistics only.
  function void int4_job_rows(ri_layer l, int s, int ks, int nslice, output int lo,
                              output int hi);
    int g = (s * ks * 4) / l.gsize();
    lo = 0;
    hi = l.br() - 1;
    if (l.mode != MODE_DEPTHWISE) return;
    lo = l.br();
    hi = -1;
    for (int s2 = 0; s2 < nslice; s2++) begin
      int k0 = s2 * ks * 4;
      int k1 = (k0 + ks * 4 < l.kdim()) ? k0 + ks * 4 : l.kdim();
      int b0;
      int b1;
      if ((s2 * ks * 4) / l.gsize() != g) continue;
      if (k0 / l.cp() == (k1 - 1) / l.cp()) begin
        b0 = (k0 % l.cp()) / 4;
        b1 = ((k1 - 1) % l.cp()) / 4;
        if (b1 > l.br() - 1) b1 = l.br() - 1;
      end else begin
        b0 = 0;
        b1 = l.br() - 1;
      end
      if (b0 < lo) lo = b0;
      if (b1 > hi) hi = b1;
    end
  endfunction

  static function bit [31:0] quad_sum(bit [3:0] present, bit [31:0] pr[4]);
    bit [31:0] s01;
    bit [31:0] s23;
    if (present[0] && present[1]) s01 = ri_fp::fadd(pr[0], pr[1]);
    else s01 = present[0] ? pr[0] : pr[1];
    if (present[2] && present[3]) s23 = ri_fp::fadd(pr[2], pr[3]);
    else s23 = present[2] ? pr[2] : pr[3];
    if ((present[0] || present[1]) && (present[2] || present[3])) return ri_fp::fadd(s01, s23);
    return (present[0] || present[1]) ? s01 : s23;
  endfunction

  // ---------------------------------------------------------------- pool
  function void exec_pool(bit [DESC_BITS-1:0] d, int cmd, inout cpl_rec_t r,
                          inout ri_exp_cpl_s c);
    ri_layer l = new();
    int np;
    int acc[];
    bit accp[];
    l.from_bits(d);
    last_layer = l;
    if (!l.check(d, cfg.SPM_BYTES)) begin
      desc_reject(l.dchk_code, l.dchk_word, r, c);
      return;
    end
    fifo_unpredicted(ri_fifo_par::writes(fifo_inj_id, ri_fifo_par::K_COMPUTE, 1, 1, 1),
                     "a pool command");
    np = l.pixels();
    st_bclass.delete();
    st_bf_adj = 0;
    st_bf_pairs = 0;
    st_groups = 0;
    spm_check_range(l.param_base, 16 * l.out_c, "parameters");
    acc = new[l.out_c * np];
    accp = new[l.out_c * np];
    for (int m = 0; m < l.out_c; m++) begin
      for (int p = 0; p < np; p++) begin
        int oy = p / l.out_w;
        int ox = p % l.out_w;
        int wh = (l.mode == POOL_GAVG) ? l.in_h : l.kh;
        int ww = (l.mode == POOL_GAVG) ? l.in_w : l.kw;
        int y0 = (l.mode == POOL_GAVG) ? 0 : oy * l.stride - l.pad_top;
        int x0 = (l.mode == POOL_GAVG) ? 0 : ox * l.stride - l.pad_left;
        bit [15:0] mx = 0;
        bit any = 0;
        bit nan = 0;
        int isum = 0;
        bit [31:0] fsum = 0;
        bit pp = 0;
        // window in raster order: rows, then columns within a row
        for (int ky = 0; ky < wh; ky++) begin
          for (int kx = 0; kx < ww; kx++) begin
            int iy = y0 + ky;
            int ix = x0 + kx;
            bit [15:0] v;
            bit vp = 0;
            bit in_win = (iy >= 0 && ix >= 0 && iy < l.in_h && ix < l.in_w);
            if (in_win) begin
              longint a = l.in_base + longint'(iy) * l.in_row_pitch +
                          longint'(ix) * l.in_pix_pitch + m * l.ein();
              spm_check_range(a, l.ein(), "pool input");
              rd_elem(a, l.ein(), v, vp);
            end else begin
              if (l.mode == POOL_MAX) continue;  // padding positions are ignored
              v = l.dtype ? 16'(l.pad_value) : {8'h0, 8'(l.pad_value)};
            end
            pp |= vp;
            if (l.mode == POOL_MAX) begin
              if (l.dtype == DT_INT8) begin
                if (!any || byte'(v[7:0]) > byte'(mx[7:0])) mx = v;
              end else begin
                if (ri_fp::bf_is_nan(v)) nan = 1;
                else if (!any || ri_fp::bf_lt(mx, v) || (mx == 16'h8000 && v == 16'h0000))
                  mx = v;
              end
              any = 1;
            end else begin
              if (l.dtype == DT_INT8) isum += int'(byte'(v[7:0]));
              else fsum = ri_fp::fadd(fsum, ri_fp::bf2f(v));
            end
          end
        end
        if (l.mode == POOL_MAX && !any)
          ri_log::error($sformatf({"pool window of pixel %0d lies in the padding only: ",
                                   "its maximum is not defined (test error)"}, p));
        if (l.mode == POOL_MAX)
          acc[m * np + p] = (l.dtype == DT_INT8) ? int'(byte'(mx[7:0])) :
                            nan ? ri_fp::QNAN : ri_fp::bf2f(mx);
        else acc[m * np + p] = (l.dtype == DT_INT8) ? isum : fsum;
        accp[m * np + p] = pp;
      end
    end
    last_nz_macs = 0;
    post_process(l, acc, accp, r, c);
    // a software abort while the command executes: at its start
    if (sw_abort_at.exists(r.desc_index)) begin
      sw_abort_at.delete(r.desc_index);
      sw_abort_now();
      abort_rec(r, c);
      mark_out_dontcare(l, cmd);
    end
  endfunction

  // ---------------------------------------------------------------- output path
  // Loads the activation table of a command (64 entries after the last record).
  function void load_pwl(ri_layer l, output ri_pwl_s t, output bit any_pois);
    longint ta = l.param_base + 16 * l.out_c;
    any_pois = 0;
    spm_check_range(ta, 8 * 64, "activation table");
    for (int i = 0; i < 64; i++) begin
      t.bp[i] = ri_bbcsr::rd16(spm, ta + 8 * i);
      t.slope[i] = ri_bbcsr::rd16(spm, ta + 8 * i + 2);
      t.off[i] = ri_bbcsr::rd16(spm, ta + 8 * i + 4);
      t.pois[i] = range_pois(ta + 8 * i, 8);
      any_pois |= t.pois[i];
    end
  endfunction

  // Post-processing of every accumulator (or pooled value) acc[m * np + p] and the output
  // writes in HWC layout; poison follows the value, its parameter record, its residual
  // element and the activation table.
  function void post_process(ri_layer l, const ref int acc[], const ref bit accp[],
                             inout cpl_rec_t r, inout ri_exp_cpl_s c);
    bit lane_p[longint unsigned];
    int nwr;
    post_begin(l);
    post_rows(l, acc, accp, 0, l.pixels(), lane_p, nwr);
    post_end(pc_per_write ? nwr : lane_p.num(), ERR_NONE, r, c);
  endfunction

  // Start of a command's output path: statistics cleared, activation table read once.
  ri_pwl_s pp_tbl;
  bit      pp_tbl_pois;
  function void post_begin(ri_layer l);
    st_q_n = 0;
    st_q_sat = 0;
    st_q_zero = 0;
    st_acc_zero = 0;
    st_seg_hits.delete();
    st_nan_out = 0;
    st_inf_out = 0;
    st_f8_out.delete();
    pp_tbl_pois = 0;
    if (l.act == ACT_PWL) load_pwl(l, pp_tbl, pp_tbl_pois);
  endfunction

  // Record fields of the output path: poisoned lanes written, and the first data error
  // of the command's loads (band streaming), if any.
  function void post_end(int npois, int first_err, inout cpl_rec_t r, inout ri_exp_cpl_s c);
    r.poison_count = npois;
    if (npois != 0 || first_err != ERR_NONE) begin
      r.status = CPL_POISONED;
      r.err_class = first_err;
      c.check_detail = 0;
      if (first_err != ERR_NONE) first_detail(r, c);
    end
  endfunction

  // Outputs of pixels p_lo .. p_hi-1 (raster order) at the layer's output base (a band's
  // base for band streaming); lane_p collects the poisoned scratchpad lanes written, nwr
  // counts the poisoned lanes of the post-processor's writes (post_writes).
  function void post_rows(ri_layer l, const ref int acc[], const ref bit accp[], input int p_lo,
                          input int p_hi, ref bit lane_p[longint unsigned], output int nwr);
    int np = l.pixels();
    bit pool_max = l.is_pool() && l.mode == POOL_MAX;
    bit ypa[];
    bit old_l[longint];
    ypa = new[(p_hi - p_lo) * l.out_c];
    post_lanes_old(l, p_lo, p_hi, old_l);
    for (int m = 0; m < l.out_c; m++) begin
      longint pa = l.param_base + 16 * m;
      int bias = ri_bbcsr::rd32(spm, pa);
      int mult = ri_bbcsr::rd32(spm, pa + 4);
      int shift = spm[pa + 8] & 8'h3F;
      byte zp = byte'(spm[pa + 9]);
      byte clo = byte'(spm[pa + 10]);
      byte chi = byte'(spm[pa + 11]);
      int res_mult = ri_bbcsr::rd16(spm, pa + 12);
      int res_shift = spm[pa + 14] & 8'h1F;
      byte res_zp = byte'(spm[pa + 15]);
      bit [15:0] blo = ri_bbcsr::rd16(spm, pa + 8);
      bit [15:0] bhi = ri_bbcsr::rd16(spm, pa + 10);
      bit pp = range_pois(pa & ~longint'(7), 16);
      for (int p = p_lo; p < p_hi; p++) begin
        int oy = p / l.out_w;
        int ox = p % l.out_w;
        longint off = longint'(oy) * l.out_row_pitch + longint'(ox) * l.out_pix_pitch +
                      m * l.eout();
        longint oa = l.out_base + off;
        longint ra = l.res_base + off;
        bit [15:0] res = 0;
        bit resp = 0;
        bit [15:0] y;
        int seg = -1;
        if (l.residual_en) begin
          spm_check_range(ra, l.eout(), "residual");
          // the post-processor's residual read (requester VPP_RD)
          void'(spm_read_words(ra, l.eout(), SPM_P_VPP_RD));
          rd_elem(ra, l.eout(), res, resp);
        end
        if (l.fp_acc() && !l.is_pool() && acc[m * np + p][30:0] == 0) st_acc_zero++;
        if (l.out_fp8) begin
          // FP8 output (numerics chapter, FP8 output): the BF16-output record
          bit [31:0] f;
          bit [7:0] y8;
          if (!l.fp_acc()) f = ri_fp::i2f(acc[m * np + p] + bias);
          else f = ri_fp::fadd(acc[m * np + p], bias);
          y8 = ri_outpath::fp8_y(f, mult, 0, 0, l.out_e5m2, l.e5m2_inf);
          st_q_n++;
          if (ri_fp8::fclass(y8, l.out_e5m2) >= ri_fp8::FC_MAX) st_q_sat++;
          if (y8[6:0] == 0) st_q_zero++;
          y8 = ri_outpath::fp8_y(f, mult, l.residual_en, res[7:0], l.out_e5m2, l.e5m2_inf);
          y8 = ri_outpath::fp8_act(y8, l.act, blo, bhi, pp_tbl, l.out_e5m2, l.e5m2_inf, seg);
          st_f8_out[8 * l.out_e5m2 + ri_fp8::fclass(y8, l.out_e5m2)] = 1;
          y = {8'h0, y8};
        end else if (l.out_fmt == 0) begin
          longint q;
          longint v;
          if (pool_max) q = acc[m * np + p];
          else if (!l.fp_acc())
            q = ri_outpath::requant_q(acc[m * np + p], bias, mult, shift);
          else q = ri_outpath::bf16_q(acc[m * np + p], bias, mult);
          st_q_n++;
          if (q > 127 || q < -128) st_q_sat++;
          if (q == 0) st_q_zero++;
          v = l.residual_en ? ri_outpath::residual_v(byte'(res[7:0]), res_zp, res_mult,
                                                     res_shift) : 0;
          y = {8'h0, ri_outpath::int8_tail(q, v, zp, clo, chi, l.act, pp_tbl, seg)};
        end else begin
          bit [31:0] f;
          if (pool_max) f = acc[m * np + p];
          else if (!l.fp_acc()) f = ri_fp::i2f(acc[m * np + p] + bias);
          else f = ri_fp::fadd(acc[m * np + p], bias);
          y = ri_outpath::bf16_y(f, mult, 0, 0);
          st_q_n++;
          if (y[14:7] == 8'hFF) st_q_sat++;
          if (y[14:0] == 0) st_q_zero++;
          y = ri_outpath::bf16_y(f, mult, l.residual_en, res);
          y = ri_outpath::bf16_act(y, l.act, blo, bhi, pp_tbl, seg);
          if (ri_fp::bf_is_nan(y)) st_nan_out++;
          if (y[14:0] == 15'h7F80) st_inf_out++;
        end
        if (seg >= 0) st_seg_hits[seg] = 1;
        begin
          bit yp = accp[m * np + p] | pp | resp | (seg >= 0 && pp_tbl_pois);
          ypa[(p - p_lo) * l.out_c + m] = yp;
          for (int i = 0; i < l.eout(); i++) begin
            spm[oa + i] = y[8*i +: 8];
            spm_pois[oa + i] = yp;
            spm_def[oa + i] = 1;
            if (spm_pdc.num() != 0) spm_pdc.delete((oa + i) >> 3);
            if (m * np + p == acc_x_idx) spm_vx[oa + i] = 1;
            else if (spm_vx.num() != 0) spm_vx.delete(oa + i);
            if (yp) lane_p[(oa + i) >> 3] = 1;
          end
        end
      end
    end
    nwr = post_writes(l, ypa, p_lo, p_hi, old_l);
  endfunction

  // Poisoned lanes of the post-processor's writes for pixels p_lo .. p_hi-1, element
  // poison in ypa[(p - p_lo) * out_c + m]. The post-processor chapter (transpose buffer,
  // write port) writes, per job (an output-channel pass of 4*E channels over a pixel
  // group) and pixel, the pixel's channels of the pass word by word, and counts each
  // write's poisoned 64-bit sub-words; the command processor adds the counts up. A lane
  // written by two writes (two pixels, or two passes, sharing it) counts twice.
  // The lanes' poison in the scratchpad follows the writes (lane_write_end): old_l holds
  // the poison of every lane the writes touch, taken before them.
  function int post_writes(ri_layer l, const ref bit ypa[], input int p_lo, input int p_hi,
                           const ref bit old_l[longint]);
    int cpp = 4 * (cfg.ACC_BYTES / cfg.ACC_BANKS / (16 * cfg.NUM_LANES));
    int wby = cfg.WORD_BITS / 8;
    int n = 0;
    bit lfull[longint];
    bit lnew[longint];
    for (int p = p_lo; p < p_hi; p++) begin
      longint oa0 = l.out_base + longint'(p / l.out_w) * l.out_row_pitch +
                    longint'(p % l.out_w) * l.out_pix_pitch;
      for (int c0 = 0; c0 < l.out_c; c0 += cpp) begin
        int c1 = (c0 + cpp < l.out_c) ? c0 + cpp : l.out_c;
        longint w = -1;
        longint ca0 = 0;
        longint ca1 = 0;
        bit lp[longint];
        lp.delete();
        for (int m = c0; m <= c1; m++) begin
          longint a = oa0 + m * l.eout();
          // a write ends at a word boundary or after the pass's last channel
          if (m == c1 || a / wby != w) begin
            if (w >= 0) begin
              n += lp.num();
              for (longint ln = ca0 >> 3; ln <= (ca1 - 1) >> 3; ln++) begin
                if (8 * ln >= ca0 && 8 * ln + 8 <= ca1) lfull[ln] = 1;
                if (lp.exists(ln)) lnew[ln] = 1;
              end
            end
            lp.delete();
            w = a / wby;
            ca0 = a;
          end
          if (m == c1) break;
          ca1 = a + l.eout();
          if (ypa[(p - p_lo) * l.out_c + m]) lp[a >> 3] = 1;
        end
      end
    end
    // scratchpad chapter, read-modify-write: a sub-word written whole takes the write's
    // poison; one written in part keeps its old poison ORed with the new (a lane written
    // whole is written by no other write of the command, so the order does not matter)
    foreach (old_l[ln]) begin
      bit pz = lfull.exists(ln) ? lnew.exists(ln) : (old_l[ln] | lnew.exists(ln));
      for (int i = 0; i < 8; i++) spm_pois[8 * ln + i] = pz;
      // a stored codeword error: fresh codeword when written whole, else read-modify-write
      if (spm_cw_err.exists(ln)) begin
        if (lfull.exists(ln)) spm_cw_err.delete(ln);
        else spm_write_lanes(8 * ln, 8 * ln + 1, SPM_P_VPP_WR);
      end
    end
    return n;
  endfunction

  // Poison of every lane the outputs of pixels p_lo .. p_hi-1 touch, before the writes.
  function void post_lanes_old(ri_layer l, input int p_lo, input int p_hi,
                               ref bit old_l[longint]);
    old_l.delete();
    for (int p = p_lo; p < p_hi; p++) begin
      longint oa0 = l.out_base + longint'(p / l.out_w) * l.out_row_pitch +
                    longint'(p % l.out_w) * l.out_pix_pitch;
      longint oa1 = oa0 + l.out_c * l.eout();
      for (longint ln = oa0 >> 3; ln <= (oa1 - 1) >> 3; ln++)
        if (!old_l.exists(ln)) old_l[ln] = spm_lane_pois(8 * ln);
    end
  endfunction

  // A write of bytes [a0, a1) in one stream (a DMA row): lanes it covers whole take the
  // poison of their written bytes, lanes it covers in part OR in their old poison
  // (old_l, taken by lane_write_begin); every byte of a lane then carries its poison.
  function void lane_write_begin(longint a0, longint a1, ref bit old_l[longint]);
    old_l.delete();
    for (longint ln = a0 >> 3; ln <= (a1 - 1) >> 3; ln++) old_l[ln] = spm_lane_pois(8 * ln);
  endfunction

  function void lane_write_end(longint a0, longint a1, const ref bit old_l[longint]);
    for (longint ln = a0 >> 3; ln <= (a1 - 1) >> 3; ln++) begin
      bit full = 8 * ln >= a0 && 8 * ln + 8 <= a1;
      bit newp = 0;
      bit pz;
      for (int i = 0; i < 8; i++)
        if (8 * ln + i >= a0 && 8 * ln + i < a1 && spm_pois[8 * ln + i]) newp = 1;
      pz = full ? newp : (old_l[ln] | newp);
      for (int i = 0; i < 8; i++) spm_pois[8 * ln + i] = pz;
    end
  endfunction

  // A band-streaming command that aborted: its buffers hold whatever its bands left.
  function void mark_bufs_undefined(ri_layer l);
    for (longint a = l.ib(0); a < l.ib(2) && a < cfg.SPM_BYTES; a++) spm_def[a] = 0;
    for (longint a = l.ob(0); a < l.ob(2) && a < cfg.SPM_BYTES; a++) spm_def[a] = 0;
  endfunction

  function void mark_out_dontcare(ri_layer l, int cmd);
    for (int p = 0; p < l.pixels(); p++) begin
      int oy = p / l.out_w;
      int ox = p % l.out_w;
      for (int m = 0; m < l.out_c * l.eout(); m++) begin
        longint oa = l.out_base + longint'(oy) * l.out_row_pitch +
                     longint'(ox) * l.out_pix_pitch + m;
        if (oa < cfg.SPM_BYTES) spm_def[oa] = 0;
      end
    end
  endfunction

  // Requantization of the numerics chapter (INT8 operands, INT8 output).
  static function byte requant(int acc, int bias, int mult, int shift, byte zp, byte clo,
                               byte chi, int act);
    ri_pwl_s t;
    int seg;
    return ri_outpath::int8_tail(ri_outpath::requant_q(acc, bias, mult, shift), 0, zp, clo,
                                 chi, act, t, seg);
  endfunction

  // Dumps one layer for the onnxruntime cross-check: the raw input tensor (HWC, Cp
  // channels), the weight matrix decoded densely from the tiles, and the accumulators.
  function void dump(ri_layer l, const ref ri_tile_s tiles[$], const ref int acc[]);
    int kd = l.kdim();
    byte wd[];
    int np = l.pixels();
    int cpn = l.cp();
    byte pv = byte'(l.pad_value[7:0]);
    if (l.wt_int4) begin
      dump_int4(l, tiles, acc);
      return;
    end
    if (l.dtype == DT_BF16) begin
      dump_bf16(l, tiles, acc);
      return;
    end
    wd = new[l.out_c * kd];
    foreach (wd[i]) wd[i] = 0;
    foreach (tiles[t]) begin
      int vi = 0;
      for (int e = 0; e < 16; e++) begin
        if (tiles[t].pattern & (1 << (15 - e))) begin
          int m = 4 * tiles[t].brow + e / 4;
          int k = 4 * tiles[t].col + e % 4;
          if (m < l.out_c && k < kd) wd[m * kd + k] = tiles[t].vals[vi];
          vi++;
        end
      end
    end
    $fdisplay(fd_dump, "LAYER %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
              n_dumped, l.mode, l.kh, l.kw, l.stride, l.dil, l.pad_top, l.pad_left,
              pv, l.in_h, l.in_w, l.in_c, cpn, l.out_h, l.out_w, l.out_c);
    $fwrite(fd_dump, "X");
    for (int y = 0; y < l.in_h; y++)
      for (int x = 0; x < l.in_w; x++)
        for (int ci = 0; ci < cpn; ci++) begin
          longint xa = l.in_base + longint'(y) * l.in_row_pitch + longint'(x) * l.in_pix_pitch + ci;
          byte xv = byte'(spm[xa]);
          $fwrite(fd_dump, " %0d", xv);
        end
    $fwrite(fd_dump, "\nW");
    foreach (wd[i]) $fwrite(fd_dump, " %0d", wd[i]);
    $fwrite(fd_dump, "\nACC");
    for (int m = 0; m < l.out_c; m++)
      for (int p = 0; p < np; p++) $fwrite(fd_dump, " %0d", acc[m * np + p]);
    $fwrite(fd_dump, "\n");
    n_dumped++;
  endfunction

  // INT4 layer for the numpy cross-check (QLAYER): the header of the other records plus
  // dtype and G, the input (INT8 decimal or BF16 hex, HWC, Cp channels), the weights
  // (INT4 decimal, '-' where the image stores no element), the BF16 scales of every
  // channel and group (channel-major) read from the scale table, the binary32 sums, the
  // FP32 bias and scale of each channel and the BF16 output f2bf(fmul(fadd(A, bias),
  // scale)) before residual and activation.
  function void dump_int4(ri_layer l, const ref ri_tile_s tiles[$], const ref int acc[]);
    int kd = l.kdim();
    int np = l.pixels();
    int cpn = l.cp();
    byte wd[];
    bit wpres[];
    wd = new[l.out_c * kd];
    wpres = new[l.out_c * kd];
    foreach (wd[i]) begin
      wd[i] = 0;
      wpres[i] = 0;
    end
    foreach (tiles[t]) begin
      int vi = 0;
      for (int e = 0; e < 16; e++) begin
        if (tiles[t].pattern & (1 << (15 - e))) begin
          int m = 4 * tiles[t].brow + e / 4;
          int k = 4 * tiles[t].col + e % 4;
          if (m < l.out_c && k < kd) begin
            wd[m * kd + k] = tiles[t].vals[vi];
            wpres[m * kd + k] = 1;
          end
          vi++;
        end
      end
    end
    $fdisplay(fd_dump,
              "QLAYER %0d %0d %0d %0d %0d %0d %0d %0d %04h %0d %0d %0d %0d %0d %0d %0d %0d %0d",
              n_dumped, l.mode, l.kh, l.kw, l.stride, l.dil, l.pad_top,
              l.pad_left, 16'(l.pad_value), l.in_h, l.in_w, l.in_c, cpn, l.out_h, l.out_w,
              l.out_c, l.dtype, l.gsize());
    $fwrite(fd_dump, "X");
    for (int y = 0; y < l.in_h; y++)
      for (int x = 0; x < l.in_w; x++)
        for (int ci = 0; ci < cpn; ci++) begin
          longint xa = l.in_base + longint'(y) * l.in_row_pitch +
                       longint'(x) * l.in_pix_pitch + l.ein() * ci;
          if (l.dtype == DT_BF16) $fwrite(fd_dump, " %02h%02h", spm[xa + 1], spm[xa]);
          else $fwrite(fd_dump, " %0d", byte'(spm[xa]));
        end
    $fwrite(fd_dump, "\nW");
    foreach (wd[i]) begin
      if (wpres[i]) $fwrite(fd_dump, " %0d", wd[i]);
      else $fwrite(fd_dump, " -");
    end
    $fwrite(fd_dump, "\nS");
    for (int m = 0; m < l.out_c; m++)
      for (int g = 0; g < l.ngroups(); g++)
        $fwrite(fd_dump, " %04h", ri_bbcsr::rd16(spm, l.scale_rec(m / 4, g) + 2 * (m % 4)));
    $fwrite(fd_dump, "\nACC");
    for (int m = 0; m < l.out_c; m++)
      for (int p = 0; p < np; p++) $fwrite(fd_dump, " %08h", acc[m * np + p]);
    $fwrite(fd_dump, "\nPAR");
    for (int m = 0; m < l.out_c; m++)
      $fwrite(fd_dump, " %08h %08h", ri_bbcsr::rd32(spm, l.param_base + 16 * m),
              ri_bbcsr::rd32(spm, l.param_base + 16 * m + 4));
    $fwrite(fd_dump, "\nY");
    for (int m = 0; m < l.out_c; m++) begin
      bit [31:0] bias = ri_bbcsr::rd32(spm, l.param_base + 16 * m);
      bit [31:0] scale = ri_bbcsr::rd32(spm, l.param_base + 16 * m + 4);
      for (int p = 0; p < np; p++)
        $fwrite(fd_dump, " %04h", ri_outpath::bf16_y(ri_fp::fadd(acc[m * np + p], bias), scale,
                                                     0, 0));
    end
    $fwrite(fd_dump, "\n");
    n_dumped++;
  endfunction

  // BF16 layer for the ml-dtypes / numpy cross-check: input (BF16 hex, HWC, Cp channels),
  // weights (BF16 hex, '-' where the image stores no element), binary32 accumulators, the
  // FP32 bias and scale of each channel, f2bf of every accumulator and the BF16 output
  // f2bf(fmul(fadd(acc, bias), scale)) before residual and activation.
  function void dump_bf16(ri_layer l, const ref ri_tile_s tiles[$], const ref int acc[]);
    int kd = l.kdim();
    int np = l.pixels();
    int cpn = l.cp();
    bit [15:0] wd[];
    bit wpres[];
    wd = new[l.out_c * kd];
    wpres = new[l.out_c * kd];
    foreach (wd[i]) begin
      wd[i] = 0;
      wpres[i] = 0;
    end
    foreach (tiles[t]) begin
      int vi = 0;
      for (int e = 0; e < 16; e++) begin
        if (tiles[t].pattern & (1 << (15 - e))) begin
          int m = 4 * tiles[t].brow + e / 4;
          int k = 4 * tiles[t].col + e % 4;
          if (m < l.out_c && k < kd) begin
            wd[m * kd + k] = tiles[t].bvals[vi];
            wpres[m * kd + k] = 1;
          end
          vi++;
        end
      end
    end
    $fdisplay(fd_dump, "BLAYER %0d %0d %0d %0d %0d %0d %0d %0d %04h %0d %0d %0d %0d %0d %0d %0d",
              n_dumped, l.mode, l.kh, l.kw, l.stride, l.dil, l.pad_top, l.pad_left,
              16'(l.pad_value), l.in_h, l.in_w, l.in_c, cpn, l.out_h, l.out_w, l.out_c);
    $fwrite(fd_dump, "X");
    for (int y = 0; y < l.in_h; y++)
      for (int x = 0; x < l.in_w; x++)
        for (int ci = 0; ci < cpn; ci++) begin
          longint xa = l.in_base + longint'(y) * l.in_row_pitch +
                       longint'(x) * l.in_pix_pitch + 2 * ci;
          $fwrite(fd_dump, " %02h%02h", spm[xa + 1], spm[xa]);
        end
    $fwrite(fd_dump, "\nW");
    foreach (wd[i]) begin
      if (wpres[i]) $fwrite(fd_dump, " %04h", wd[i]);
      else $fwrite(fd_dump, " -");
    end
    $fwrite(fd_dump, "\nACC");
    for (int m = 0; m < l.out_c; m++)
      for (int p = 0; p < np; p++) $fwrite(fd_dump, " %08h", acc[m * np + p]);
    $fwrite(fd_dump, "\nPAR");
    for (int m = 0; m < l.out_c; m++)
      $fwrite(fd_dump, " %08h %08h", ri_bbcsr::rd32(spm, l.param_base + 16 * m),
              ri_bbcsr::rd32(spm, l.param_base + 16 * m + 4));
    $fwrite(fd_dump, "\nF2BF");
    for (int m = 0; m < l.out_c; m++)
      for (int p = 0; p < np; p++) $fwrite(fd_dump, " %04h", ri_fp::f2bf(acc[m * np + p]));
    $fwrite(fd_dump, "\nY");
    for (int m = 0; m < l.out_c; m++) begin
      bit [31:0] bias = ri_bbcsr::rd32(spm, l.param_base + 16 * m);
      bit [31:0] scale = ri_bbcsr::rd32(spm, l.param_base + 16 * m + 4);
      for (int p = 0; p < np; p++)
        $fwrite(fd_dump, " %04h", ri_outpath::bf16_y(ri_fp::fadd(acc[m * np + p], bias), scale,
                                                     0, 0));
    end
    $fwrite(fd_dump, "\n");
    n_dumped++;
  endfunction

  // FP8 layer for the ml-dtypes cross-check (fd_dump8): the header with the activation and
  // weight formats, input bytes (HWC, Cp channels), weight bytes ('-' where the image
  // stores no element), binary32 accumulators, the FP32 bias and scale of each channel,
  // and f2f8(fmul(fadd(acc, bias), scale)) of every accumulator in the three output modes
  // (E4M3, E5M2 saturating, E5M2 infinity), before residual and activation.
  function void dump_fp8(ri_layer l, const ref ri_tile_s tiles[$], const ref int acc[]);
    int kd = l.kdim();
    int np = l.pixels();
    int cpn = l.cp();
    bit [7:0] wd[];
    bit wpres[];
    wd = new[l.out_c * kd];
    wpres = new[l.out_c * kd];
    foreach (wd[i]) begin
      wd[i] = 0;
      wpres[i] = 0;
    end
    foreach (tiles[t]) begin
      int vi = 0;
      for (int e = 0; e < 16; e++) begin
        if (tiles[t].pattern & (1 << (15 - e))) begin
          int m = 4 * tiles[t].brow + e / 4;
          int k = 4 * tiles[t].col + e % 4;
          if (m < l.out_c && k < kd) begin
            wd[m * kd + k] = tiles[t].vals[vi];
            wpres[m * kd + k] = 1;
          end
          vi++;
        end
      end
    end
    $fwrite(fd_dump8, "FLAYER %0d %0d %0d %0d %0d %0d %0d %0d %02h", n_dumped8, l.mode, l.kh,
            l.kw, l.stride, l.dil, l.pad_top, l.pad_left, 8'(l.pad_value));
    $fdisplay(fd_dump8, " %0d %0d %0d %0d %0d %0d %0d %0d %0d", l.in_h, l.in_w, l.in_c, cpn,
              l.out_h, l.out_w, l.out_c, l.act_e5m2, l.wt_e5m2);
    $fwrite(fd_dump8, "X");
    for (int y = 0; y < l.in_h; y++)
      for (int x = 0; x < l.in_w; x++)
        for (int ci = 0; ci < cpn; ci++) begin
          longint xa = l.in_base + longint'(y) * l.in_row_pitch +
                       longint'(x) * l.in_pix_pitch + ci;
          $fwrite(fd_dump8, " %02h", spm[xa]);
        end
    $fwrite(fd_dump8, "\nW");
    foreach (wd[i]) begin
      if (wpres[i]) $fwrite(fd_dump8, " %02h", wd[i]);
      else $fwrite(fd_dump8, " -");
    end
    $fwrite(fd_dump8, "\nACC");
    for (int m = 0; m < l.out_c; m++)
      for (int p = 0; p < np; p++) $fwrite(fd_dump8, " %08h", acc[m * np + p]);
    $fwrite(fd_dump8, "\nPAR");
    for (int m = 0; m < l.out_c; m++)
      $fwrite(fd_dump8, " %08h %08h", ri_bbcsr::rd32(spm, l.param_base + 16 * m),
              ri_bbcsr::rd32(spm, l.param_base + 16 * m + 4));
    for (int mode = 0; mode < 3; mode++) begin
      $fwrite(fd_dump8, "\n%s", (mode == 0) ? "YE4" : (mode == 1) ? "YE5S" : "YE5I");
      for (int m = 0; m < l.out_c; m++) begin
        bit [31:0] bias = ri_bbcsr::rd32(spm, l.param_base + 16 * m);
        bit [31:0] scale = ri_bbcsr::rd32(spm, l.param_base + 16 * m + 4);
        for (int p = 0; p < np; p++) begin
          bit [7:0] y8 = ri_outpath::fp8_y(ri_fp::fadd(acc[m * np + p], bias), scale, 0, 0,
                                           mode != 0, mode == 2);
          $fwrite(fd_dump8, " %02h", y8);
        end
      end
    end
    $fwrite(fd_dump8, "\n");
    n_dumped8++;
  endfunction
endclass
