// ri_tb_cmn_fifo_one: one ri_fifo instance under random traffic (see ri_tb_cmn_fifo).
// Inputs change at the falling edge; outputs are checked against the model before the
// rising edge; the model takes the handshakes at the rising edge.
module ri_tb_cmn_fifo_one #(
    parameter int unsigned DEPTH    = 4,
    parameter bit          PARITY   = 1'b0,
    parameter int unsigned SEED_OFS = 0
) (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  localparam int unsigned WIDTH  = 16;
  localparam int unsigned CNT_W  = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 20000;

  logic             clk;
  logic             rst_n;
  logic             flush;
  logic             push_valid;
  logic             push_ready;
  logic [WIDTH-1:0] push_data;
  logic             pop_valid;
  logic             pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;
  logic             parity_err;

  ri_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .PARITY(PARITY)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count),
      .o_parity_err(parity_err)
  );

  logic [WIDTH-1:0] model_q[$];
  int unsigned      max_seen;
  int unsigned      pushes;
  int unsigned      pops;

  initial begin
    clk = 1'b0;
    wait (i_run === 1'b1);
    forever #5 clk = ~clk;
  end

  task automatic err(input string msg);
    o_errs++;
    if (o_errs < 20) $display("ERROR fifo depth %0d @%0t: %s", DEPTH, $time, msg);
  endtask

  initial begin
    bit do_push;
    bit do_pop;
    bit do_flush;
    int mode;
    o_done     = 1'b0;
    o_errs     = 0;
    rst_n      = 1'b0;
    flush      = 1'b0;
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    push_data  = '0;
    max_seen   = 0;
    pushes     = 0;
    pops       = 0;
    wait (i_run === 1'b1);
    repeat (SEED_OFS % 7) void'($urandom());
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cyc = 0; cyc < CYCLES; cyc++) begin
      @(negedge clk);
      // traffic phases: fill-biased, drain-biased, balanced
      mode       = (cyc / 500) % 3;
      push_valid = ($urandom_range(0, 99) < (mode == 0 ? 85 : mode == 1 ? 25 : 55));
      pop_ready  = ($urandom_range(0, 99) < (mode == 0 ? 25 : mode == 1 ? 85 : 55));
      push_data  = WIDTH'($urandom());
      flush      = ($urandom_range(0, 999) < 8);
      #1;
      if (pop_valid !== (model_q.size() != 0)) err($sformatf("pop_valid %b, model holds %0d",
                                                            pop_valid, model_q.size()));
      if (model_q.size() != 0 && pop_data !== model_q[0])
        err($sformatf("pop_data %h expected %h", pop_data, model_q[0]));
      if (push_ready !== (model_q.size() < DEPTH))
        err($sformatf("push_ready %b with %0d of %0d held", push_ready, model_q.size(), DEPTH));
      if (32'(count) !== model_q.size())
        err($sformatf("count %0d expected %0d", count, model_q.size()));
      if (parity_err !== 1'b0) err("parity error on clean traffic");
      do_push  = push_valid && push_ready;
      do_pop   = pop_valid && pop_ready;
      do_flush = flush;
      @(posedge clk);
      if (do_flush) begin
        model_q.delete();
      end else begin
        if (do_pop) begin
          void'(model_q.pop_front());
          pops++;
        end
        if (do_push) begin
          model_q.push_back(push_data);
          pushes++;
        end
      end
      if (model_q.size() > max_seen) max_seen = model_q.size();
    end
    if (max_seen != DEPTH) err($sformatf("never reached full (max %0d)", max_seen));
    // full throughput: simultaneous push and pop every cycle on a non-empty FIFO
    @(negedge clk);
    flush = 1'b1;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    @(negedge clk);
    flush = 1'b0;
    model_q.delete();
    for (int cyc = 0; cyc < 200; cyc++) begin
      push_valid = 1'b1;
      pop_ready  = (cyc > 0);
      push_data  = WIDTH'(cyc);
      #1;
      if (DEPTH > 1 && cyc > 0 && !(push_ready && pop_valid))
        err("no simultaneous push and pop in the streaming phase");
      if (pop_valid && pop_ready) begin
        if (model_q.size() == 0) err("pop without data");
        else if (pop_data !== model_q.pop_front()) err("streaming order");
      end
      if (push_valid && push_ready) model_q.push_back(push_data);
      @(negedge clk);
    end
    $display("fifo depth %0d parity %0d: %0d pushes, %0d pops, max fill %0d", DEPTH, PARITY,
             pushes, pops, max_seen);
    o_done = 1'b1;
  end
endmodule
