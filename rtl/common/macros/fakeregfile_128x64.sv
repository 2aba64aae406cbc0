// fakeregfile_128x64: behavioural simulation model of the ASAP7 platform macro of the same
// name, a register file of 128 words of 64 bits with one read and one write port (Liberty
// area 275.188 um2), written from the pin list of its LEF and Liberty views: rclk, ren_in,
// raddr_in[6:0], rdata_out[63:0], wclk, wen_in, waddr_in[6:0], wdata_in[63:0],
// wmask_in[63:0]. Synthesis never reads this file as logic: the flow treats the macro as
// a black box with the platform's LEF and Liberty views.
// Function: at a rising wclk edge with wen_in high, every bit of wdata_in whose wmask_in
// bit is set is written to the word at waddr_in; at a rising rclk edge with ren_in high,
// the word at raddr_in is read into rdata_out.
// Latency: one cycle; rdata_out changes after the rclk edge that samples the read (the
// Liberty rclk-to-rdata_out arc).
// Not given by the LEF or Liberty views, assumed here: rdata_out holds between reads,
// and with rclk and wclk on one clock a read of the word written at the same edge
// returns the old word (the read samples the array before the write lands).
module fakeregfile_128x64 (
    // read port
    input  logic        rclk,       // read clock
    input  logic        ren_in,     // read enable, active high
    input  logic [ 6:0] raddr_in,   // read word address
    output logic [63:0] rdata_out,  // read data
    // write port
    input  logic        wclk,       // write clock
    input  logic        wen_in,     // write enable, active high
    input  logic [ 6:0] waddr_in,   // write word address
    input  logic [63:0] wdata_in,   // write data
    input  logic [63:0] wmask_in    // write mask, a set bit writes its data bit
);


  logic [63:0] mem[128];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end
  // Non-blocking update above: a read at the same edge sees the old word.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

`ifndef SYNTHESIS
  a_rd_known :
  assert property (@(posedge rclk) !$isunknown(ren_in) && (!ren_in || !$isunknown(raddr_in)))
  else $error("fakeregfile_128x64: read enable or address unknown");
  a_wr_known :
  assert property (@(posedge wclk) !$isunknown(wen_in) && (!wen_in || !$isunknown(waddr_in)))
  else $error("fakeregfile_128x64: write enable or address unknown");
`endif

endmodule
