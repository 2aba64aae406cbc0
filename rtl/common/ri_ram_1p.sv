// ri_ram_1p: synchronous single-port RAM wrapper. A write (i_en && i_we) stores i_wdata
// at i_addr; a read (i_en && !i_we) returns the word on o_rdata one cycle later, and
// o_rdata holds until the next read. No reset and no initial contents: a word never
// written reads as unknown in simulation.
// Latency: one cycle read. Callers register o_rdata before ECC decode.
// Technology mapping: arrays above MACRO_MIN_BITS go to ASAP7 fakeram macros in the
// g_macro branch below; smaller arrays stay flops.
module ri_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,    // clock
    input  logic             i_en,     // access enable
    input  logic             i_we,     // 1 write, 0 read
    input  logic [   AW-1:0] i_addr,   // word address
    input  logic [WIDTH-1:0] i_wdata,  // write data
    output logic [WIDTH-1:0] o_rdata   // read data, one cycle after a read
);

  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH) > MACRO_MIN_BITS;

  if (USE_MACRO) begin : g_macro
    // Macro mapping point. Synthesis replaces this behavioural array with a tiling of
    // ASAP7 fakeram macros (one-port, no write mask): depth tiles selected by the high
    // address bits with a registered read select, width tiles side by side. Until that
    // mapping exists this branch holds the same behavioural model as g_flops.
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end
    assign o_rdata = rdata_r;
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end
    assign o_rdata = rdata_r;
  end

  // ------------------------------------------------------------ parameter checks
  if (WIDTH < 1) begin : g_width_check
    $error("ri_ram_1p: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_depth_check
    $error("ri_ram_1p: DEPTH must be at least 2");
  end

`ifndef SYNTHESIS
  a_en_known :
  assert property (@(posedge i_clk) !$isunknown(i_en))
  else $error("ri_ram_1p: enable unknown");
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}) && 32'(i_addr) < DEPTH)
  else $error("ri_ram_1p: address unknown or beyond depth");
`endif

endmodule
