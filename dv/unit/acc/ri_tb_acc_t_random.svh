// t_random: random pixel groups on alternating banks (ping-pong) with random pass sizes,
// group counts, gaps, entry locality, marker groups, pg_last on an update or a marker,
// random slot valids, row tags, extreme operands and poison; the post-processor engine
// drains every entry of each full bank in random order at a random rate and releases it
// after a random wait (down to the cycle after its last drain request). +PG=n sets the
// number of pixel groups.
class ri_tb_acc_t_random extends ri_tb_acc_harness;
  function new(input virtual ri_tb_acc_if v);
    super.new(v, "random");
  endfunction

  virtual task run();
    int unsigned npg;
    npg = (S > 8) ? 120 : 1500;
    void'($value$plusargs("PG=%d", npg));
    cp_on      = 1'b1;
    cp_pg_left = npg;
    settle();
    require(n_pg == npg, $sformatf("%0d pixel groups", npg));
    require(n_releases == npg, "every bank released");
    for (int unsigned d = 1; d <= RAM_DIST; d++)
      require(model.n_dist[d] >= 10, $sformatf("10 updates at issue distance %0d", d));
    require(n_poison_words != 0, "poisoned words drained");
  endtask
endclass
