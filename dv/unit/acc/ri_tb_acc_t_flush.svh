// t_flush: random traffic interrupted by i_flush at chosen points: at a random cycle, in
// the middle of a drain (drain responses in flight are dropped), right after a pg_last
// group (its bank never becomes full), while both banks hold data, and with nothing in
// flight; traffic restarts the cycle after each flush on bank 0, and every entry must
// read as zero until updated again.
class ri_tb_acc_t_flush extends ri_tb_acc_harness;
  function new(input virtual ri_tb_acc_if v);
    super.new(v, "flush");
  endfunction

  virtual task run();
    cp_on = 1'b1;
    for (int k = 0; k < 20; k++) begin
      cp_pg_left = 1000;
      case (k % 5)
        0: idle_cycles($urandom_range(50, 1500));
        1: begin
          while (!(vpp_active && vpp_list.size() < E / 2)) step();
        end
        2: begin
          while (!(closed[0] && !full_m[0])) step();
        end
        3: begin
          while (!(full_m[0] && cp_active && cp_bank == 1'b1 && cp_left < 4)) step();
        end
        default: begin
          cp_pg_left = 0;
          settle();
        end
      endcase
      do_flush();
    end
    cp_pg_left = (S > 8) ? 6 : 20;
    settle();
    require(n_releases >= 6, "pixel groups released after the last flush");
  endtask
endclass
