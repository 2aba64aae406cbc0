// ri_tb_cmn_rr_arb_one: one round-robin arbiter against the rule of the Common cells
// chapter: a priority pointer (reset: requester 0); the grant is the lowest requesting
// index at or above the pointer, else the lowest requesting index; i_advance with a
// request moves the pointer past the granted requester. Checks every cycle: one-hot
// grant, no grant without request, a grant whenever there is a request, index agrees,
// grant equals the model. Fairness: with all requesting and advance high, every window
// of N grants holds each requester once; with requesters that hold their request until
// granted, no requester waits more than N - 1 grants.
module ri_tb_cmn_rr_arb_one #(
    parameter int unsigned N = 5
) (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  localparam int unsigned IW = $clog2(N);

  logic          clk;
  logic          rst_n;
  logic [ N-1:0] req;
  logic          advance;
  logic [ N-1:0] grant;
  logic [IW-1:0] grant_idx;

  ri_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req      (req),
      .i_advance  (advance),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  int unsigned ptr;
  int unsigned waits[N];

  initial begin
    clk = 1'b0;
    wait (i_run === 1'b1);
    forever #5 clk = ~clk;
  end

  task automatic err(input string msg);
    o_errs++;
    if (o_errs < 20) $display("ERROR rr_arb N %0d @%0t: %s", N, $time, msg);
  endtask

  function automatic int model_grant(input logic [N-1:0] r);
    for (int i = 0; i < N; i++) if (r[(ptr+i)%N]) return (ptr + i) % N;
    return -1;
  endfunction

  // one cycle: drive, check against the model, advance the model; returns the grant
  task automatic cycle(input logic [N-1:0] r, input bit adv, output int g);
    @(negedge clk);
    req     = r;
    advance = adv;
    #1;
    g = model_grant(r);
    if ($countones(grant) > 1) err($sformatf("grant %b not one-hot", grant));
    if ((grant & ~r) != '0) err($sformatf("grant %b without request %b", grant, r));
    if (r != '0 && grant == '0) err($sformatf("no grant for request %b", r));
    if (grant != '0 && !grant[grant_idx]) err($sformatf("index %0d, grant %b", grant_idx, grant));
    if (g >= 0 && grant !== (N'(1) << g))
      err($sformatf("grant %b expected %0d (req %b, pointer %0d)", grant, g, r, ptr));
    if (g < 0 && grant !== '0) err("grant without request");
    @(posedge clk);
    if (adv && g >= 0) ptr = (g + 1) % N;
  endtask

  initial begin
    int                  g;
    int                  seen     [N];
    logic        [N-1:0] r;
    logic        [N-1:0] hold;
    int unsigned         max_wait;
    o_done  = 1'b0;
    o_errs  = 0;
    rst_n   = 1'b0;
    req     = '0;
    advance = 1'b0;
    ptr     = 0;
    wait (i_run === 1'b1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // fairness: all requesting
    for (int w = 0; w < 50; w++) begin
      foreach (seen[i]) seen[i] = 0;
      for (int k = 0; k < N; k++) begin
        cycle('1, 1'b1, g);
        if (g >= 0) seen[g]++;
        else err("no model grant");
        if (grant != '0) seen[grant_idx] += 0;
      end
      foreach (seen[i])
      if (seen[i] != 1)
        err($sformatf("window %0d: requester %0d granted %0d times", w, i, seen[i]));
    end
    // random requests and advance, exact model
    for (int n = 0; n < 5000; n++) begin
      r = N'($urandom());
      if ($urandom_range(0, 9) == 0) r = '0;
      cycle(r, $urandom_range(0, 1), g);
    end
    // requests held until granted, advance on every grant: bounded wait
    hold     = '0;
    max_wait = 0;
    foreach (waits[i]) waits[i] = 0;
    for (int n = 0; n < 5000; n++) begin
      hold |= N'($urandom()) & N'($urandom());
      cycle(hold, 1'b1, g);
      if (g >= 0) begin
        for (int i = 0; i < N; i++)
        if (hold[i] && i != g) begin
          waits[i]++;
          if (waits[i] > max_wait) max_wait = waits[i];
        end
        waits[g] = 0;
        hold[g]  = 1'b0;
      end
    end
    if (max_wait > N - 1) err($sformatf("a requester waited %0d grants", max_wait));
    $display("rr_arb N %0d: longest wait %0d grants", N, max_wait);
    o_done = 1'b1;
  end
endmodule
