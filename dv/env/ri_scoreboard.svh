// ri_scoreboard: compares what the block did with the reference model. External memory:
// every byte the model expects written must have been written with the expected value
// and poison, and no other byte may be written (byte exact, by strobe). Completion
// records: field by field (cycles only non-zero), written in ring order, each after the
// B response of every write of its command. Interrupts: the done interrupt rises only
// after a record of an irq_en command was written; the fatal and corrected-error
// interrupts stay low unless the test expects them. Bytes a test marks in maybe_wr (the
// outputs of an aborted command, which the specification leaves undefined) may be
// written with any value or not at all, as may the model's exp_maybe bytes (its own
// prediction of the same), except that a byte of an aborted command the model computed
// (exp_part_v) must have the model's value and poison when written. err_info and err_addr are compared where the model predicts
// them (check_detail, except info_dc bits and addr_dc). An aborted command's poison
// count and nz_macs are "the statistics so far" and are not compared, except for a
// rejected descriptor
// (never executed: both zero).
class ri_scoreboard;
  ri_ref_model   model;
  ri_axi_monitor mon;
  ri_irq_monitor irq;
  int            epoch;  // only bursts of this reset epoch are judged
  bit            expect_fatal;
  bit            expect_ce;
  int            max_print                                             = 12;
  int            n_checked;
  bit            maybe_wr[longint unsigned];
  bit            pc_loose[int];  // model command -> poison count checked by the test itself

  function new(ri_ref_model m, ri_axi_monitor a, ri_irq_monitor i);
    model = m;
    mon   = a;
    irq   = i;
  endfunction

  function void check_all();
    bit     [7:0] act        [longint unsigned];
    bit           act_p      [longint unsigned];
    longint       first_aw   [longint unsigned];
    int           nbad = 0;
    int           nmiss = 0;
    int           nextra = 0;
    bit           loose      [longint unsigned];
    // statistics bytes of executed-and-aborted records (poison count, nz_macs)
    foreach (model.exp_cpl[i]) begin
      if (pc_loose.exists(model.exp_cpl[i].cmd)) begin
        longint ca = slot_addr(model.exp_cpl[i].rec.desc_index);
        for (int b = 16; b < 20; b++) loose[ca+b] = 1;
      end
      if (stats_loose(model.exp_cpl[i])) begin
        longint ca = slot_addr(model.exp_cpl[i].rec.desc_index);
        for (int b = 16; b < 20; b++) loose[ca+b] = 1;
        for (int b = 24; b < 32; b++) loose[ca+b] = 1;
      end
    end
    // final image of every written byte of this epoch
    foreach (mon.wr_log[i]) begin
      ri_axi_wr_txn t = mon.wr_log[i];
      if (t.epoch != epoch) continue;
      foreach (t.bytes[a]) begin
        act[a]   = t.bytes[a];
        act_p[a] = t.pois[a];
        if (!first_aw.exists(a)) first_aw[a] = t.t_aw;
      end
    end
    foreach (model.exp_wr[a]) begin
      n_checked++;
      if (!act.exists(a)) begin
        if (++nmiss <= max_print)
          ri_log::error($sformatf(
                        "memory %010h: expected write of %02h (command %0d) missing",
                        a,
                        model.exp_wr[a],
                        model.exp_wr_cmd[a]
                        ));
      end else if (!model.exp_dontcare.exists(a) && !loose.exists(a) &&
                   (act[a] != model.exp_wr[a] || act_p[a] != model.exp_wr_pois[a])) begin
        if (++nbad <= max_print)
          ri_log::error($sformatf(
                        "memory %010h: wrote %02h poison %0d, expected %02h poison %0d (cmd %0d)",
                        a,
                        act[a],
                        act_p[a],
                        model.exp_wr[a],
                        model.exp_wr_pois[a],
                        model.exp_wr_cmd[a]
                        ));
      end
    end
    foreach (act[a]) begin
      if (!model.exp_wr.exists(a) && !maybe_wr.exists(a) && model.exp_part_v.exists(a) &&
          (act[a] != model.exp_part_v[a] || act_p[a] != model.exp_part_p[a])) begin
        if (++nbad <= max_print)
          ri_log::error($sformatf(
                        "memory %010h: aborted command %0d wrote %02h poison %0d, expected %02h %0d",
                        a, model.exp_part_cmd[a], act[a], act_p[a], model.exp_part_v[a],
                        model.exp_part_p[a]));
      end
      if (!model.exp_wr.exists(a) && !maybe_wr.exists(a) && !model.exp_maybe.exists(a)) begin
        if (++nextra <= max_print)
          ri_log::error($sformatf("memory %010h: unexpected write of %02h", a, act[a]));
      end
    end
    if (nbad + nmiss + nextra != 0)
      ri_log::error(
          $sformatf(
          "memory image: %0d wrong, %0d missing, %0d unexpected bytes", nbad, nmiss, nextra));
    check_records(act);
    check_order();
    check_irq();
  endfunction

  // Record writes matched to the model's records: the k-th write to a completion-ring
  // slot is the k-th expected record of that slot (slots are reused when the ring wraps).
  bit     [CPL_BITS-1:0] seen_rec[int];  // model command -> record as written
  longint                seen_aw[int];  // model command -> cycle of its address phase
  longint                slot_of[int];

  // An executed command that aborted: its poison count and nz_macs are the statistics so
  // far. A rejected descriptor (DESC, or unreadable: tag 0) was never executed.
  function bit stats_loose(ri_exp_cpl_s e);
    return e.rec.status == CPL_ABORTED && e.rec.err_class != ERR_DESC && e.rec.tag != 0;
  endfunction

  function longint slot_addr(int desc_index);
    return model.cpl_base + 32 * (desc_index & ((1 << model.ring_log2) - 1));
  endfunction

  function void collect_records();
    int k    [longint];
    int order[longint] [$];
    seen_rec.delete();
    seen_aw.delete();
    foreach (model.exp_cpl[i]) begin
      longint ca = slot_addr(model.exp_cpl[i].rec.desc_index);
      order[ca].push_back(model.exp_cpl[i].cmd);
      slot_of[model.exp_cpl[i].cmd] = ca;
    end
    foreach (mon.wr_log[j]) begin
      ri_axi_wr_txn t = mon.wr_log[j];
      if (t.epoch != epoch) continue;
      foreach (order[ca]) begin
        if (t.bytes.exists(ca)) begin
          bit [CPL_BITS-1:0] rb;
          int                cmd;
          if (!k.exists(ca)) k[ca] = 0;
          if (k[ca] >= order[ca].size()) begin
            ri_log::error($sformatf("completion slot %010h written more often than expected", ca));
            continue;
          end
          cmd = order[ca][k[ca]++];
          for (int b = 0; b < CPL_BYTES; b++) begin
            if (!t.bytes.exists(ca + b)) begin
              ri_log::error($sformatf("record at %010h not written as one burst", ca));
              break;
            end
            rb[8*b+:8] = t.bytes[ca+b];
          end
          seen_rec[cmd] = rb;
          seen_aw[cmd]  = t.t_aw;
        end
      end
    end
  endfunction

  function void check_records(const ref bit [7:0] act[longint unsigned]);
    collect_records();
    foreach (model.exp_cpl[i]) begin
      ri_exp_cpl_s e = model.exp_cpl[i];
      cpl_rec_t    r;
      string       s;
      if (!seen_rec.exists(e.cmd)) begin
        ri_log::error($sformatf(
                      "completion record %0d (tag %04h) not written", e.rec.desc_index, e.rec.tag));
        continue;
      end
      r = seen_rec[e.cmd];
      s = $sformatf("record %0d: ", e.rec.desc_index);
      if (r.tag != e.rec.tag)
        ri_log::error($sformatf("%stag %04h, expected %04h", s, r.tag, e.rec.tag));
      if (r.status != e.rec.status)
        ri_log::error($sformatf(
                      "%sstatus %0d, expected %0d (err_class %0d info %08h)",
                      s,
                      r.status,
                      e.rec.status,
                      r.err_class,
                      r.err_info
                      ));
      if (e.check_class && r.err_class != e.rec.err_class)
        ri_log::error($sformatf("%serr_class %0d, expected %0d", s, r.err_class, e.rec.err_class));
      if (r.desc_index != e.rec.desc_index)
        ri_log::error($sformatf("%sdesc_index %0d, expected %0d", s, r.desc_index, e.rec.desc_index
                      ));
      if (stats_loose(e) || pc_loose.exists(e.cmd)) begin
        // executed and aborted: the statistics so far are not predicted
      end else if (r.poison_count != e.rec.poison_count)
        ri_log::error($sformatf(
                      "%spoison_count %0d, expected %0d", s, r.poison_count, e.rec.poison_count));
      if (!stats_loose(e) &&
          {r.nz_macs_hi, r.nz_macs_lo} != {e.rec.nz_macs_hi, e.rec.nz_macs_lo})
        ri_log::error($sformatf(
                      "%snz_macs %0d, expected %0d",
                      s,
                      {
                        r.nz_macs_hi, r.nz_macs_lo
                      },
                      {
                        e.rec.nz_macs_hi, e.rec.nz_macs_lo
                      }
                      ));
      if (r.cycles == 0) ri_log::error({s, "cycles is zero"});
      if (e.check_detail && (((r.err_info ^ e.rec.err_info) & ~e.info_dc) != 0 ||
                             (!e.addr_dc && {r.err_addr_hi, r.err_addr_lo} !=
                              {e.rec.err_addr_hi, e.rec.err_addr_lo})))
        ri_log::error($sformatf(
                      "%serr_info %08h addr %02h%08h, expected %08h %02h%08h",
                      s,
                      r.err_info,
                      r.err_addr_hi,
                      r.err_addr_lo,
                      e.rec.err_info,
                      e.rec.err_addr_hi,
                      e.rec.err_addr_lo
                      ));
      if (r.rsvd3 != 0) ri_log::error({s, "reserved bits set"});
    end
  endfunction

  // Ring order of records, and every write of a command answered before its record.
  function void check_order();
    longint prev = -1;
    foreach (model.exp_cpl[i]) begin
      int cmd = model.exp_cpl[i].cmd;
      if (!seen_aw.exists(cmd)) continue;
      if (seen_aw[cmd] < prev)
        ri_log::error($sformatf(
                      "record %0d written before the record of an earlier command",
                      model.exp_cpl[i].rec.desc_index
                      ));
      prev = seen_aw[cmd];
    end
    foreach (mon.wr_log[j]) begin
      ri_axi_wr_txn t = mon.wr_log[j];
      int           cmd = -1;
      bit           is_rec = 0;
      if (t.epoch != epoch) continue;
      foreach (t.bytes[a]) begin
        if (model.exp_wr_cmd.exists(a)) begin
          cmd    = model.exp_wr_cmd[a];
          is_rec = (a >= model.cpl_base && a < model.cpl_base + 32 * (1 << model.ring_log2));
        end
        break;
      end
      if (cmd < 0 || is_rec) continue;
      if (t.t_b < 0)
        ri_log::error($sformatf("write burst at %010h never got its B response", t.addr));
      else if (seen_aw.exists(cmd) && seen_aw[cmd] <= t.t_b)
        ri_log::error($sformatf(
                      "record of cmd %0d at cycle %0d before B of its write %010h (cycle %0d)",
                      cmd,
                      seen_aw[cmd],
                      t.addr,
                      t.t_b
                      ));
    end
  endfunction

  function void check_irq();
    longint first_rec = -1;
    if (model.n_irq_done > 0) begin
      foreach (model.exp_cpl[i])
      if (model.exp_cpl[i].irq_en && first_rec < 0 && seen_aw.exists(model.exp_cpl[i].cmd))
        first_rec = seen_aw[model.exp_cpl[i].cmd];
      if (irq.rise[0].size() == 0) ri_log::error("irq_done never rose");
      else if (first_rec >= 0 && irq.rise[0][0] < first_rec)
        ri_log::error(
            $sformatf(
            "irq_done rose at cycle %0d before the record write at %0d", irq.rise[0][0], first_rec
            ));
    end else if (irq.rise[0].size() != 0)
      ri_log::error($sformatf("irq_done rose at cycle %0d with no irq_en record", irq.rise[0][0]));
    if (!expect_fatal && !model.elog.ev_fatal && irq.rise[2].size() != 0)
      ri_log::error($sformatf("irq_fatal rose at cycle %0d", irq.rise[2][0]));
    if (!expect_ce && irq.rise[1].size() != 0)
      ri_log::error($sformatf("irq_ce rose at cycle %0d", irq.rise[1][0]));
  endfunction
endclass
