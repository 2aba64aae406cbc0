// t_reset: random traffic with drains in flight, interrupted by a reset of 1 to 4 cycles
// at a random point, six times; after each reset both banks are allocated again (every
// entry reads as zero until updated) and traffic restarts on bank 0.
class ri_tb_acc_t_reset extends ri_tb_acc_harness;
  function new(input virtual ri_tb_acc_if v);
    super.new(v, "reset");
  endfunction

  virtual task run();
    cp_on = 1'b1;
    for (int k = 0; k < 6; k++) begin
      cp_pg_left = 1000;
      idle_cycles($urandom_range(300, 3000));
      do_reset($urandom_range(1, 4));
    end
    cp_pg_left = (S > 8) ? 6 : 20;
    settle();
    require(n_releases >= 6, "pixel groups released after the last reset");
  endtask
endclass
