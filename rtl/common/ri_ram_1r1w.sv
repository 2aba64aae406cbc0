// ri_ram_1r1w: synchronous RAM wrapper with one read and one write port on one clock.
// A read (i_re) returns mem[i_raddr] on o_rdata one cycle later and o_rdata holds until
// the next read; a write (i_we) stores i_wdata at i_waddr. A read of the address being
// written in the same cycle returns the OLD word. No reset and no initial contents.
// Latency: one cycle read. Callers register o_rdata before ECC decode.
// Technology mapping: arrays above MACRO_MIN_BITS go to ASAP7 fakeregfile (1R1W)
// macros in the g_macro branch below; smaller arrays stay flops.
module ri_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,    // clock
    // read port
    input  logic             i_re,     // read enable
    input  logic [   AW-1:0] i_raddr,  // read word address
    output logic [WIDTH-1:0] o_rdata,  // read data, one cycle after i_re
    // write port
    input  logic             i_we,     // write enable
    input  logic [   AW-1:0] i_waddr,  // write word address
    input  logic [WIDTH-1:0] i_wdata   // write data
);

  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH) > MACRO_MIN_BITS;

  if (USE_MACRO) begin : g_macro
    // Macro mapping point. Synthesis replaces this behavioural array with ASAP7
    // fakeregfile macros (1R1W), depth tiles selected by the high address bits with a
    // registered read select, width tiles side by side; a macro whose same-address
    // behaviour differs gets a bypass of the old word here. Until that mapping exists
    // this branch holds the same behavioural model as g_flops.
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end
    assign o_rdata = rdata_r;
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end
    // Non-blocking update above: a same-cycle read sees the old word.
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end
    assign o_rdata = rdata_r;
  end

  // ------------------------------------------------------------ parameter checks
  if (WIDTH < 1) begin : g_width_check
    $error("ri_ram_1r1w: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_depth_check
    $error("ri_ram_1r1w: DEPTH must be at least 2");
  end

`ifndef SYNTHESIS
  a_en_known :
  assert property (@(posedge i_clk) !$isunknown({i_re, i_we}))
  else $error("ri_ram_1r1w: enable unknown");
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr) && 32'(i_raddr) < DEPTH)
  else $error("ri_ram_1r1w: read address unknown or beyond depth");
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr) && 32'(i_waddr) < DEPTH)
  else $error("ri_ram_1r1w: write address unknown or beyond depth");
`endif

endmodule
