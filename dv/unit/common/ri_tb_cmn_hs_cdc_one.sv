// ri_tb_cmn_hs_cdc_one: one ri_hs_cdc instance with the given clock half periods (see
// ri_tb_cmn_hs_cdc). Both sides leave reset together.
module ri_tb_cmn_hs_cdc_one #(
    parameter int unsigned SRC_HALF_PS = 2000,
    parameter int unsigned DST_HALF_PS = 3000
) (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  localparam int unsigned WIDTH = 24;
  localparam int unsigned WORDS = 400;

  logic             src_clk;
  logic             dst_clk;
  logic             src_rst_n;
  logic             dst_rst_n;
  logic             src_valid;
  logic             src_ready;
  logic [WIDTH-1:0] src_data;
  logic             dst_valid;
  logic             dst_ready;
  logic [WIDTH-1:0] dst_data;

  ri_hs_cdc #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_src_clk  (src_clk),
      .i_src_rst_n(src_rst_n),
      .i_src_valid(src_valid),
      .o_src_ready(src_ready),
      .i_src_data (src_data),
      .i_dst_clk  (dst_clk),
      .i_dst_rst_n(dst_rst_n),
      .o_dst_valid(dst_valid),
      .i_dst_ready(dst_ready),
      .o_dst_data (dst_data)
  );

  logic [WIDTH-1:0] sent_q[$];
  int unsigned      received;
  logic             src_fin;

  initial src_clk = 1'b0;
  initial dst_clk = 1'b0;
  always #(SRC_HALF_PS) src_clk = i_run ? ~src_clk : 1'b0;
  always #(DST_HALF_PS) dst_clk = i_run ? ~dst_clk : 1'b0;

  task automatic err(input string msg);
    o_errs++;
    if (o_errs < 20) $display("ERROR hs_cdc @%0t: %s", $time, msg);
  endtask

  // source side
  initial begin
    src_rst_n = 1'b0;
    src_valid = 1'b0;
    src_data  = '0;
    src_fin   = 1'b0;
    wait (i_run === 1'b1);
    repeat (4) @(posedge src_clk);
    @(negedge src_clk);
    // release both resets together
    src_rst_n = 1'b1;
    for (int n = 0; n < WORDS; n++) begin
      @(negedge src_clk);
      repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 6) : 0) @(negedge src_clk);
      src_valid = 1'b1;
      src_data  = WIDTH'($urandom());
      forever begin
        #1;
        if (src_ready) break;
        @(negedge src_clk);
      end
      // accepted at the next rising edge
      sent_q.push_back(src_data);
      @(negedge src_clk);
      src_valid = 1'b0;
      src_data  = WIDTH'($urandom());  // data may change once accepted
    end
    src_fin = 1'b1;
  end

  // destination side
  initial begin
    logic [WIDTH-1:0] held;
    logic             waiting;
    dst_rst_n = 1'b0;
    dst_ready = 1'b0;
    o_errs    = 0;
    o_done    = 1'b0;
    received  = 0;
    waiting   = 1'b0;
    held      = '0;
    wait (i_run === 1'b1);
    wait (src_rst_n === 1'b1);
    dst_rst_n = 1'b1;
    while (received < WORDS) begin
      @(negedge dst_clk);
      dst_ready = ($urandom_range(0, 99) < 60);
      #1;
      if (waiting && (!dst_valid || dst_data !== held)) err("destination word dropped or changed");
      waiting = 1'b0;
      if (dst_valid) begin
        if (dst_ready) begin
          if (sent_q.size() == 0) err($sformatf("word %h delivered, none sent", dst_data));
          else if (dst_data !== sent_q[0])
            err($sformatf("word %0d: got %h expected %h", received, dst_data, sent_q[0]));
          if (sent_q.size() != 0) void'(sent_q.pop_front());
          received++;
        end else begin
          waiting = 1'b1;
          held    = dst_data;
        end
      end
    end
    // nothing more may arrive
    dst_ready = 1'b1;
    repeat (30) begin
      @(negedge dst_clk);
      if (dst_valid) err("extra word delivered");
    end
    if (!src_fin) err("source not finished");
    $display("hs_cdc %0d/%0d ps: %0d words delivered", SRC_HALF_PS, DST_HALF_PS, received);
    o_done = 1'b1;
  end
endmodule
