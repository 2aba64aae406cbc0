// ri_fv_cp_dq_tb: simulation driver of the descriptor queue proof harness (ri_fv_cp_dq).
// It runs the harness's concurrent SVA under a short random stimulus that obeys the
// harness's environment: reservations as the ring fetch makes them, pushes only with a
// reservation, pops only of a valid head, phases that fill and drain the queue, random
// injection arming (queue and other targets, single shot and every write, masks of a few
// bits), random tracked pushes and one reset under traffic. The run fails on any SVA
// failure, on a stimulus too weak (tracked heads, corrupted heads, full queue, single
// shots) or on the cycle watchdog. The runner's RI_CONFIG_SENSOR define selects Sensor-hub.
// +SEED=n seeds the generator. Last line: RESULT: PASS or RESULT: FAIL <reason>.
module ri_fv_cp_dq_tb;
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;

`ifdef RI_CONFIG_SENSOR
  localparam int unsigned CONFIG = CONFIG_SENSOR;
`else
  localparam int unsigned CONFIG = CONFIG_VISION;
`endif
  localparam cfg_t CFG = cfg_select(CONFIG);
  localparam int unsigned DEPTH = CFG.DQ_DEPTH;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned WATCHDOG = 50000;
  localparam int unsigned PHASE = 500;

  logic                    clk;
  logic                    rst_n;
  logic                    reserve;
  logic                    push_valid;
  dq_entry_t               push_data;
  logic                    track;
  logic                    inj_arm;
  logic                    inj_every;
  logic        [      3:0] inj_target;
  logic        [     72:0] inj_mask;
  logic                    pop;
  logic                    pop_valid;
  dq_entry_t               pop_data;
  logic                    parity_err;
  logic                    inj_done;
  logic        [CNT_W-1:0] count;
  int unsigned             cyc;
  int unsigned             n_trk;
  int unsigned             n_trk_bad;
  int unsigned             n_full;
  int unsigned             n_shot;
  int unsigned             p_push;  // percent
  int unsigned             p_pop;  // percent
  int unsigned             seed;

  ri_fv_cp_dq #(
      .CONFIG(CONFIG)
  ) u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_reserve   (reserve),
      .i_push_valid(push_valid),
      .i_push_data (push_data),
      .i_track     (track),
      .i_inj_arm   (inj_arm),
      .i_inj_every (inj_every),
      .i_inj_target(inj_target),
      .i_inj_mask  (inj_mask),
      .i_pop       (pop),
      .o_pop_valid (pop_valid),
      .o_pop_data  (pop_data),
      .o_parity_err(parity_err),
      .o_inj_done  (inj_done),
      .o_count     (count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      if (u_fv.trk_head && pop) begin
        n_trk <= n_trk + 1;
        if (u_fv.trk_bad) n_trk_bad <= n_trk_bad + 1;
      end
      if (32'(count) == DEPTH) n_full <= n_full + 1;
      if (inj_done) n_shot <= n_shot + 1;
    end
  end

  function automatic logic [72:0] pick_mask();
    logic [72:0] m;
    m = '0;
    case ($urandom_range(
        3
    ))
      0: m[$urandom_range(72)] = 1'b1;
      1: begin
        m[$urandom_range(72)] = 1'b1;
        m[$urandom_range(72)] = 1'b1;
      end
      2: m[$urandom_range(72, 64)] = 1'b1;
      default: begin
        for (int i = 0; i < 73; i += 32) m[i+:32] ^= $urandom();
      end
    endcase
    return m;
  endfunction

  task automatic drive();
    if (cyc % PHASE == 0) begin
      p_push = $urandom_range(100, 20);
      p_pop  = $urandom_range(100, 5);
    end
    reserve    = ($urandom_range(99) < p_push);
    push_valid = (u_fv.rsv_r != '0) && ($urandom_range(99) < p_push);
    for (int i = 0; i < $bits(dq_entry_t); i += 32) push_data[i+:32] = $urandom();
    track = ($urandom_range(3) == 0);
    pop   = pop_valid && ($urandom_range(99) < p_pop);
    if ($urandom_range(199) == 0) begin
      inj_arm    = ($urandom_range(2) != 0);
      inj_every  = ($urandom_range(3) == 0);
      inj_target = ($urandom_range(3) == 0) ? INJ_SPM : INJ_DQ;
      inj_mask   = pick_mask();
    end else if ($urandom_range(39) == 0) begin
      inj_arm = 1'b0;  // the register file clears the arm bit after a shot
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cyc        = 0;
    n_trk      = 0;
    n_trk_bad  = 0;
    n_full     = 0;
    n_shot     = 0;
    p_push     = 60;
    p_pop      = 50;
    rst_n      = 1'b0;
    reserve    = 1'b0;
    push_valid = 1'b0;
    push_data  = '0;
    track      = 1'b0;
    inj_arm    = 1'b0;
    inj_every  = 1'b0;
    inj_target = INJ_DQ;
    inj_mask   = '0;
    pop        = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (cyc < CYCLES) begin
      @(negedge clk);
      rst_n = !(cyc >= CYCLES / 2 && cyc < CYCLES / 2 + 3);
      drive();
    end
    @(negedge clk);
    if (u_fv.sva_fails != 0) begin
      $display("RESULT: FAIL %0d SVA failures", u_fv.sva_fails);
    end else if (n_trk < 200 || n_trk_bad < 5 || n_full < 100 || n_shot < 5) begin
      $display("RESULT: FAIL stimulus too weak: %0d tracked, %0d corrupted, %0d full, %0d shots",
               n_trk, n_trk_bad, n_full, n_shot);
    end else begin
      $display("tracked heads %0d (corrupted %0d), full-queue cycles %0d, single shots %0d", n_trk,
               n_trk_bad, n_full, n_shot);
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
