// t_inject_every: every accumulator write injected (inj_every) under random traffic on
// both banks: first with one flip (corrected on every RAM read by an update or a drain,
// several corrections in one cycle queue behind o_ce), then with two flips (every RAM
// word read is uncorrectable: reported, poisoned, written back clean), then clean traffic
// with injection off. Updates forwarded within four cycles must stay clean and silent.
class ri_tb_acc_t_inject_every extends ri_tb_acc_harness;
  function new(input virtual ri_tb_acc_if v);
    super.new(v, "inject_every");
  endfunction

  virtual task run();
    int unsigned npg;
    npg = (S > 8) ? 12 : 60;
    set_inj(1'b1, 1'b1, INJ_ACC, one_flip($urandom_range(0, CW - 1)));
    idle_cycles(3);
    cp_on      = 1'b1;
    cp_pg_left = npg;
    settle();
    set_inj(1'b0, 1'b0, INJ_NONE, '0);
    idle_cycles(3);
    set_inj(1'b1, 1'b1, INJ_ACC, two_flips());
    idle_cycles(3);
    cp_pg_left = npg;
    settle();
    set_inj(1'b0, 1'b0, INJ_NONE, '0);
    idle_cycles(3);
    cp_pg_left = 4;
    settle();
    require(n_ce_exp > 50, "corrected reads under inj_every");
    require(n_ue_exp > 20, "uncorrectable reads under inj_every");
    require(n_inj_exp == n_inj_seen, "one o_inj_done per injected write");
  endtask
endclass
