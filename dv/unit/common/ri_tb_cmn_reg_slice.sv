// ri_tb_cmn_reg_slice: ri_reg_slice against a one-entry model (o_ready = !o_valid ||
// i_ready, registered valid and data). Phase 1: valid and ready always high, one word per
// cycle after the first. Phase 2: random valid gaps and random output stalls; the output
// must hold while stalled and words arrive once, in order.
module ri_tb_cmn_reg_slice (
    input  logic i_run,
    output logic o_done,
    output int   o_errs
);
  localparam int unsigned WIDTH = 12;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  ri_reg_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  logic             m_valid;
  logic [WIDTH-1:0] m_data;

  initial begin
    clk = 1'b0;
    wait (i_run === 1'b1);
    forever #5 clk = ~clk;
  end

  task automatic err(input string msg);
    o_errs++;
    if (o_errs < 20) $display("ERROR reg_slice @%0t: %s", $time, msg);
  endtask

  task automatic cycle(input bit v, input bit r, input logic [WIDTH-1:0] dat);
    bit take_in;
    bit take_out;
    @(negedge clk);
    in_valid  = v;
    out_ready = r;
    in_data   = dat;
    #1;
    if (out_valid !== m_valid) err($sformatf("o_valid %b expected %b", out_valid, m_valid));
    if (m_valid && out_data !== m_data) err($sformatf("o_data %h expected %h", out_data, m_data));
    if (in_ready !== (!m_valid || r)) err($sformatf("o_ready %b", in_ready));
    take_in  = v && in_ready;
    take_out = out_valid && r;
    @(posedge clk);
    if (take_in) begin
      m_valid = 1'b1;
      m_data  = dat;
    end else if (take_out) begin
      m_valid = 1'b0;
    end
  endtask

  initial begin
    int n_out;
    o_done    = 1'b0;
    o_errs    = 0;
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    in_data   = '0;
    m_valid   = 1'b0;
    m_data    = '0;
    wait (i_run === 1'b1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // full throughput
    for (int n = 0; n < 100; n++) cycle(1'b1, 1'b1, WIDTH'(n));
    cycle(1'b0, 1'b1, '0);
    cycle(1'b0, 1'b1, '0);
    // random stalls
    for (int n = 0; n < 5000; n++) cycle($urandom_range(0, 99) < 70, $urandom_range(0, 99) < 60,
                                         WIDTH'($urandom()));
    o_done = 1'b1;
  end
endmodule
