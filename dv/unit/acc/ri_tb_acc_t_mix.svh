// t_mix: command overlap at the accumulator's ports (dataflow chapter, Command overlap).
// Commands of 1 to 4 pixel groups alternate between INT8 and BF16 in random order, on one
// running bank alternation. A command's groups start only when o_upd_idle is high after
// the previous command's last group has left the port (the command processor's rule,
// with the scheduler idle), while the
// post-processor engine still drains and releases the previous command's banks at its
// own random rate: a drain of one operand type beside updates of the other. Every drain
// is checked against the model as in the other tests; the RTL's one-type-at-a-time
// assertions run throughout. Required: at least a quarter of the switches find a bank of
// the previous command full or being drained, and both switch directions occur.
class ri_tb_acc_t_mix extends ri_tb_acc_harness;
  localparam int unsigned UPD_IDLE_MAX = 16;  // cycles from the last group to o_upd_idle

  function new(input virtual ri_tb_acc_if v);
    super.new(v, "mix");
  endfunction

  virtual task run();
    int unsigned ncmd;
    int unsigned n_busy_switch = 0;
    int unsigned n_i2b = 0;
    int unsigned n_b2i = 0;
    int unsigned w;
    bit          bank = 1'b0;
    bit          bf = 1'b0;
    bit          prev_bf;
    ncmd = (S > 8) ? 40 : 160;
    void'($value$plusargs("CMDS=%d", ncmd));
    for (int unsigned k = 0; k < ncmd; k++) begin
      prev_bf = bf;
      bf = 1'($urandom_range(0, 1));
      if (k != 0) begin
        // the overlap rule: the previous command's groups have left the update path. The
        // last group's port cycle is covered by the scheduler's delay line at the top
        // level (o_upd_idle does not count it), so the poll starts one cycle later.
        step();
        w = 0;
        while (vif.upd_idle !== 1'b1) begin
          step();
          w++;
          if (w > UPD_IDLE_MAX) begin
            fail("o_upd_idle not high within 16 cycles of the last group");
            break;
          end
        end
        if (vpp_active || full_m[0] || full_m[1] || closed[0] || closed[1]) n_busy_switch++;
        if (!prev_bf && bf) n_i2b++;
        if (prev_bf && !bf) n_b2i++;
      end
      if (bf) begin
        bf_bank    = bank;
        bf_on      = 1'b1;
        bf_pg_left = $urandom_range(1, 4);
        while (bf_pg_left != 0 || bf_active || sq.size() != 0) step();
        bank  = bf_bank;
        bf_on = 1'b0;
      end else begin
        cp_bank    = bank;
        cp_on      = 1'b1;
        cp_pg_left = $urandom_range(1, 4);
        while (cp_pg_left != 0 || cp_active) step();
        bank  = cp_bank;
        cp_on = 1'b0;
      end
    end
    settle();
    require(n_releases == n_pg, "every bank released");
    require(n_busy_switch * 4 >= ncmd - 1, "a quarter of the switches with a bank draining");
    require(n_i2b >= 3 && n_b2i >= 3, "three switches INT8 to BF16 and three BF16 to INT8");
    $display("  mix: %0d commands, %0d switches with a bank of the previous one busy,",
             ncmd, n_busy_switch);
    $display("  mix: %0d switches INT8 to BF16, %0d BF16 to INT8", n_i2b, n_b2i);
  endtask
endclass
