// t_inject: directed register-controlled injection into the accumulator (inj_target
// INJ_ACC: word 0 of the written entry takes inj_mask[39:0]; mask bits above 39 are set
// and must be ignored). The injection fields change only while the pipeline is quiet, and
// a single shot is disarmed after o_inj_done as the register file does, except where
// noted. Cases, all on bank 0, drained at the end:
//   single data-bit flip read back by a later update from the RAM: corrected, one o_ce;
//   poison-bit flip with inj_arm held high: the single shot is not repeated;
//   check-bit flip found by the drain: corrected, exact data;
//   double flip read by a later update: one ERR_ACC_UE report and a poisoned sum of the
//   data as stored, written back clean (the drain finds poison, no second report);
//   double flip found by the drain: report and poison on the drained word;
//   double flip on a first write, the next update 1 to 4 cycles later: forwarded, clean;
//   double flip read by an update from the RAM while a second update follows 1 to 4
//   cycles later: the second one's RAM word is replaced by a forward and is not reported;
//   another target armed: nothing injected;
//   the pg_last group's write injected: found by the drain.
class ri_tb_acc_t_inject extends ri_tb_acc_harness;
  function new(input virtual ri_tb_acc_if v);
    super.new(v, "inject");
  endfunction

  virtual task run();
    g_sv_pct      = 50;
    g_prefix_pct  = 30;
    g_one_row_pct = 10;
    g_pois_pct    = 10;
    g_ext_pct     = 20;
    wait_free(0);
    set_inj(1'b1, 1'b0, INJ_ACC, one_flip($urandom_range(0, ACC_DW - 1)));
    idle_cycles(3);
    send(0, 1);
    idle_cycles(8);
    send(0, 1);
    idle_cycles(8);
    auto_disarm = 1'b0;
    set_inj(1'b1, 1'b0, INJ_ACC, one_flip(ACC_DW));
    idle_cycles(3);
    send(0, 2);
    send(0, 3);
    idle_cycles(6);
    send(0, 2);
    send(0, 3);
    idle_cycles(8);
    set_inj(1'b0, 1'b0, INJ_ACC, '0);
    auto_disarm = 1'b1;
    idle_cycles(3);
    set_inj(1'b1, 1'b0, INJ_ACC, one_flip(ACC_DW + 1 + $urandom_range(0, ACC_CHK - 1)));
    idle_cycles(3);
    send(0, 4);
    idle_cycles(8);
    set_inj(1'b1, 1'b0, INJ_ACC, two_flips());
    idle_cycles(3);
    send(0, 5);
    idle_cycles(8);
    send(0, 5);
    idle_cycles(8);
    set_inj(1'b1, 1'b0, INJ_ACC, two_flips());
    idle_cycles(3);
    send(0, 6);
    idle_cycles(8);
    for (int unsigned d = 1; d <= 4; d++) begin
      set_inj(1'b1, 1'b0, INJ_ACC, two_flips());
      idle_cycles(3);
      send(0, 6 + d);
      idle_cycles(d - 1);
      send(0, 6 + d);
      idle_cycles(8);
    end
    for (int unsigned d = 1; d <= 4; d++) begin
      set_inj(1'b1, 1'b0, INJ_ACC, two_flips());
      idle_cycles(3);
      send(0, 13 + d);
      idle_cycles(8);
      send(0, 13 + d);
      idle_cycles(d - 1);
      send(0, 13 + d);
      idle_cycles(8);
    end
    set_inj(1'b1, 1'b0, INJ_SPM, two_flips());
    idle_cycles(3);
    send(0, 11);
    idle_cycles(6);
    send(0, 11);
    idle_cycles(8);
    set_inj(1'b0, 1'b0, INJ_NONE, '0);
    idle_cycles(3);
    send(0, 12);
    idle_cycles(8);
    set_inj(1'b1, 1'b0, INJ_ACC, two_flips());
    idle_cycles(3);
    send(0, 13, 1'b1, 1'b0);
    settle();
    require(n_inj_exp == 14, "fourteen single-shot injections");
    require(n_ce_exp >= 3, "three corrected reads");
    require(n_ue_exp >= 7, "seven uncorrectable reads");
    require(n_poison_words >= 7, "seven poisoned words drained");
  endtask
endclass
