// t_fwd: directed read-after-write patterns on both banks. Per bank: a run of
// back-to-back updates of one entry; one entry updated at every issue distance 1 to 6;
// alternating entries; rotations over three and four entries (distances 3 and 4); marker
// groups between updates of one entry; a random mix over three entries with gaps and
// markers; a long run; then pg_last on an update (bank 0) or on a marker the cycle after
// the last update (bank 1), and the other bank starts the next cycle while the first
// drains. Then pixel groups that update every entry once right after the bank's release
// (first update adds to zero), a pixel group of a single pg_last update and one of a
// single marker (every entry drains as zero).
class ri_tb_acc_t_fwd extends ri_tb_acc_harness;
  function new(input virtual ri_tb_acc_if v);
    super.new(v, "fwd");
  endfunction

  virtual task run();
    int unsigned x;
    g_sv_pct      = 60;
    g_prefix_pct  = 30;
    g_one_row_pct = 20;
    g_pois_pct    = 20;
    g_ext_pct     = 20;
    for (int i = 0; i < 2; i++) begin
      bit b;
      b = 1'(i);
      wait_free(b);
      repeat (8) send(b, 1);
      idle_cycles(6);
      for (int unsigned d = 1; d <= 6; d++) begin
        repeat (6) begin
          send(b, 2 + d);
          idle_cycles(d - 1);
        end
        idle_cycles(6);
      end
      repeat (8) begin
        send(b, 10);
        send(b, 11);
      end
      repeat (5) begin
        send(b, 12);
        send(b, 13);
        send(b, 14);
      end
      repeat (5) begin
        send(b, 15);
        send(b, 16);
        send(b, 17);
        send(b, 18);
      end
      for (int k = 0; k < 40; k++) begin
        if ($urandom_range(0, 2) == 0) send(b, 20, 1'b0, 1'b1);
        else send(b, 20);
      end
      repeat (10) begin
        send(b, 19);
        send(b, 0, 1'b0, 1'b1);
      end
      for (int k = 0; k < 300; k++) begin
        x = $urandom_range(0, 9);
        if (x == 0) send(b, 21, 1'b0, 1'b1);
        else send(b, 21 + $urandom_range(0, 2));
        if ($urandom_range(0, 2) == 0) idle_cycles($urandom_range(1, 5));
      end
      repeat (64) send(b, 22);
      send(b, 23);
      if (b == 0) begin
        send(b, 23, 1'b1, 1'b0);
      end else begin
        send(b, 23, 1'b1, 1'b1);
      end
    end
    // every entry once, right after each bank's release
    for (int i = 0; i < 2; i++) begin
      bit b;
      b = 1'(i);
      wait_free(b);
      for (int unsigned e = 0; e < E; e++) send(b, e);
      send(b, 0, 1'b1, 1'b1);
    end
    wait_free(0);
    send(0, E - 1, 1'b1, 1'b0);
    wait_free(1);
    send(1, 0, 1'b1, 1'b1);
    settle();
    for (int unsigned d = 1; d <= RAM_DIST; d++)
      require(model.n_dist[d] >= 20, $sformatf("20 updates at issue distance %0d", d));
    require(n_pg == 6, "six pixel groups");
    require(n_zero_entries >= E, "a bank of never-updated entries drained");
    require(n_poison_words != 0, "poisoned words drained");
  endtask
endclass
