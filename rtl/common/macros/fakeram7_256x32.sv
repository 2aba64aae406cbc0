// fakeram7_256x32: behavioural simulation model of the ASAP7 platform macro of the same
// name, a one-port SRAM of 256 words of 32 bits (Liberty area 343.985 um2), written from the
// pin list of its LEF and Liberty views: clk, ce_in, we_in, addr_in[7:0], wd_in[31:0],
// rd_out[31:0]. Synthesis never reads this file as logic: the flow treats the macro as a
// black box with the platform's LEF and Liberty views.
// Function: at a rising clk edge with ce_in high, we_in high writes wd_in to the word at
// addr_in (no write mask: every bit is written), we_in low reads that word into rd_out.
// Latency: one cycle; rd_out changes after the clk edge that samples the read (the
// Liberty clk-to-rd_out arc).
// Not given by the LEF or Liberty views, assumed here as in a compiled SRAM with an
// output register: rd_out holds between reads (a write or an idle cycle leaves it).
module fakeram7_256x32 (
    input  logic        clk,      // clock
    input  logic        ce_in,    // chip enable, active high
    input  logic        we_in,    // 1 write, 0 read (with ce_in)
    input  logic [ 7:0] addr_in,  // word address
    input  logic [31:0] wd_in,    // write data
    output logic [31:0] rd_out    // read data
);


  logic [31:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge clk) !$isunknown(ce_in) && (!ce_in || !$isunknown({we_in, addr_in})))
  else $error("fakeram7_256x32: enable or address unknown");
`endif

endmodule
