// ri_fv_spm_arb_tb: simulation driver of the arbiter proof harness (ri_fv_spm_arb). It runs
// the harness's concurrent SVA under a short random stimulus that obeys the harness's
// environment: requests held until granted, random partial writes (read-modify-write),
// forced write-back cycles, a starvation limit changed between phases and sometimes
// during a wait, and one reset under traffic. The run fails on any SVA failure, on a
// stimulus too weak to exercise promotion, read-modify-write and forced cycles, or on
// the cycle watchdog. +SEED=n seeds the generator. Last line: RESULT: PASS or FAIL.
module ri_fv_spm_arb_tb;
  import ri_pkg::*;

  localparam int unsigned N = SPM_REQS;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG = 60000;
  localparam int unsigned PHASE = 2000;  // cycles between limit changes

  logic                clk;
  logic                rst_n;
  logic        [N-1:0] valid;
  logic        [N-1:0] partial;
  logic                wb_force;
  logic        [  7:0] limit;
  logic        [  3:0] trk;
  logic        [N-1:0] grant;
  logic        [N-1:0] waiting_q;  // requests not granted at the last edge
  int unsigned         cyc;
  int unsigned         n_grant;
  int unsigned         n_prom_grant;
  int unsigned         n_rmw;
  int unsigned         n_forced;
  int unsigned         max_over;  // longest wait beyond the largest limit of the wait
  int unsigned         load;  // request probability in percent
  int unsigned         seed;

  ri_fv_spm_arb u_fv (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (valid),
      .i_partial (partial),
      .i_wb_force(wb_force),
      .i_limit   (limit),
      .i_trk     (trk),
      .o_grant   (grant)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Sample the cycle's outcome at the edge (before the registers update).
  always @(posedge clk) begin
    waiting_q <= valid & ~grant;
    cyc       <= cyc + 1;
    if (rst_n) begin
      if (grant != '0) n_grant <= n_grant + 1;
      if ((grant & u_fv.promoted & valid) != '0 && (valid & ~u_fv.promoted) != '0) begin
        n_prom_grant <= n_prom_grant + 1;
      end
      if ((grant & partial) != '0) n_rmw <= n_rmw + 1;
      if (wb_force && !u_fv.any_prom && u_fv.elig != '0) n_forced <= n_forced + 1;
      for (int unsigned k = 0; k < N; k++) begin
        if (valid[k] && !grant[k] && u_fv.wait_r[k] > 9'(u_fv.lim_cur[k]) &&
            32'(u_fv.wait_r[k]) - 32'(u_fv.lim_cur[k]) > max_over) begin
          max_over <= 32'(u_fv.wait_r[k]) - 32'(u_fv.lim_cur[k]);
        end
      end
    end
  end

  function automatic logic [7:0] pick_limit();
    case ($urandom_range(
        7
    ))
      0: return 8'd0;
      1: return 8'd1;
      2: return 8'd2;
      3: return 8'd4;
      4: return 8'd8;
      5: return 8'($urandom_range(40));
      6: return 8'($urandom_range(255, 200));
      default: return 8'd16;
    endcase
  endfunction

  // New inputs at the falling edge; a waiting request stays unchanged.
  task automatic drive();
    for (int unsigned k = 0; k < N; k++) begin
      if (!waiting_q[k]) begin
        valid[k]   = ($urandom_range(99) < load);
        partial[k] = ($urandom_range(3) == 0);
      end
    end
    wb_force = ($urandom_range(9) == 0);
    if (cyc % PHASE == 0) begin
      limit = pick_limit();
      load  = $urandom_range(95, 30);
    end else if ($urandom_range(499) == 0) begin
      limit = pick_limit();
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cyc          = 0;
    n_grant      = 0;
    n_prom_grant = 0;
    n_rmw        = 0;
    n_forced     = 0;
    max_over     = 0;
    load         = 70;
    trk          = '0;
    rst_n        = 1'b0;
    valid        = '0;
    partial      = '0;
    wb_force     = 1'b0;
    limit        = 8'd2;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (cyc < CYCLES) begin
      @(negedge clk);
      drive();
      // Reset under traffic once, in the middle of the run.
      rst_n = !(cyc >= CYCLES / 2 && cyc < CYCLES / 2 + 3);
    end
    @(negedge clk);
    if (u_fv.sva_fails != 0) begin
      $display("RESULT: FAIL %0d SVA failures", u_fv.sva_fails);
    end else if (n_prom_grant < 100 || n_rmw < 100 || n_forced < 100) begin
      $display("RESULT: FAIL stimulus too weak: %0d promoted grants, %0d rmw, %0d forced",
               n_prom_grant, n_rmw, n_forced);
    end else begin
      $display("grants %0d, promoted over others %0d, rmw %0d, forced %0d, longest wait %0d",
               n_grant, n_prom_grant, n_rmw, n_forced, max_over);
      $display("  cycles beyond the largest starve_limit of the wait (bound 35)");
      $display("RESULT: PASS");
    end
    $finish;
  end

  initial begin
    wait (cyc >= WATCHDOG);
    $display("RESULT: FAIL watchdog: %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
