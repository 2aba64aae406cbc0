// ri_ram_1p: synchronous single-port RAM wrapper. A write (i_en && i_we) stores i_wdata
// at i_addr; a read (i_en && !i_we) returns the word on o_rdata one cycle later, and
// o_rdata holds until the next read. No reset and no initial contents: a word never
// written reads as unknown in simulation.
// Latency: one cycle read. Callers register o_rdata before ECC decode.
// Technology mapping: an array of more than MACRO_MIN_BITS bits is tiled from ASAP7
// fakeram macros (g_macro: one port, no write mask), chosen by macro_pick(): ND depth
// tiles selected by the high address bits, with the read's tile kept in a register for
// the output select, and NW macros side by side sharing enable and address, so a write
// always writes the whole word. Smaller arrays stay flops (g_flops).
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

  // ------------------------------------------------------------ macro candidates
  // ASAP7 fakeram macros: words, bits and Liberty area (um2 x 1000). The deepest tiling
  // allowed is MAX_DEPTH_TILES, so that the read data path is the macro's clock-to-output
  // delay and one 4:1 select before the caller's register.
  localparam int unsigned NUM_MACROS = 6;
  localparam int unsigned MAX_DEPTH_TILES = 4;
  localparam int unsigned M_2048X39 = 0;
  localparam int unsigned M_256X256 = 1;
  localparam int unsigned M_64X256 = 2;
  localparam int unsigned M_256X34 = 3;
  localparam int unsigned M_256X32 = 4;
  localparam int unsigned M_128X64 = 5;
  localparam int unsigned MACRO_WORDS[NUM_MACROS] = '{2048, 256, 64, 256, 256, 128};
  localparam int unsigned MACRO_BITS[NUM_MACROS] = '{39, 256, 256, 34, 32, 64};
  localparam longint unsigned MACRO_AREA[NUM_MACROS] = '{
      3353857,
      2751883,
      1517411,
      365484,
      343985,
      343985
  };

  // Fewest macros over the candidates within MAX_DEPTH_TILES depth tiles, then the least
  // total macro area among those; the first candidate wins a tie. Fewest macros first:
  // every macro adds a placement blockage, pin access and routing around it (the
  // router's memory grows with them), and a wider or deeper macro is cheaper per bit
  // than its count in small ones suggests once the halo is counted. NUM_MACROS when none
  // fits.
  function automatic int unsigned macro_pick(input int unsigned w, input int unsigned d);
    int unsigned     best;
    int unsigned     best_num;
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     nd;
    int unsigned     nw;
    best      = NUM_MACROS;
    best_num  = '1;
    best_area = '1;
    for (int unsigned m = 0; m < NUM_MACROS; m++) begin
      nd   = (d + MACRO_WORDS[m] - 1) / MACRO_WORDS[m];
      nw   = (w + MACRO_BITS[m] - 1) / MACRO_BITS[m];
      area = longint'(nd) * longint'(nw) * MACRO_AREA[m];
      if (nd <= MAX_DEPTH_TILES &&
          (nd * nw < best_num || (nd * nw == best_num && area < best_area))) begin
        best      = m;
        best_num  = nd * nw;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (USE_MACRO) begin : g_macro
    localparam int unsigned MID = macro_pick(WIDTH, DEPTH);
    localparam int unsigned MD = MACRO_WORDS[MID];  // words per macro
    localparam int unsigned MW = MACRO_BITS[MID];  // bits per macro
    localparam int unsigned ND = (DEPTH + MD - 1) / MD;  // depth tiles
    localparam int unsigned NW = (WIDTH + MW - 1) / MW;  // width tiles
    localparam int unsigned TW = NW * MW;  // bits of one depth tile, with padding
    localparam int unsigned MAW = $clog2(MD);  // macro address bits
    localparam int unsigned SW = (ND > 1) ? $clog2(ND) : 1;  // depth tile select bits

    logic [MAW-1:0]         maddr;  // word address inside a macro
    logic [ SW-1:0]         tsel;  // depth tile of i_addr
    logic [ TW-1:0]         wdata_pad;  // write data, padding bits zero
    logic [ ND-1:0][TW-1:0] tile_rdata;  // read data of each depth tile

    assign wdata_pad = TW'(i_wdata);
    if (ND > 1) begin : g_tsel
      assign maddr = i_addr[MAW-1:0];
      assign tsel  = SW'(i_addr[AW-1:MAW]);
    end else begin : g_tsel_none
      assign maddr = MAW'(i_addr);
      assign tsel  = '0;
    end

    for (genvar d = 0; d < ND; d++) begin : g_row
      logic ce;  // this depth tile is accessed
      assign ce = i_en && (tsel == SW'(d));
      for (genvar w = 0; w < NW; w++) begin : g_col
        if (MID == M_2048X39) begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(maddr),
              .wd_in  (wdata_pad[w*MW+:MW]),
              .rd_out (tile_rdata[d][w*MW+:MW])
          );
        end else if (MID == M_256X256) begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(maddr),
              .wd_in  (wdata_pad[w*MW+:MW]),
              .rd_out (tile_rdata[d][w*MW+:MW])
          );
        end else if (MID == M_64X256) begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(maddr),
              .wd_in  (wdata_pad[w*MW+:MW]),
              .rd_out (tile_rdata[d][w*MW+:MW])
          );
        end else if (MID == M_256X34) begin : g_m
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(maddr),
              .wd_in  (wdata_pad[w*MW+:MW]),
              .rd_out (tile_rdata[d][w*MW+:MW])
          );
        end else if (MID == M_256X32) begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(maddr),
              .wd_in  (wdata_pad[w*MW+:MW]),
              .rd_out (tile_rdata[d][w*MW+:MW])
          );
        end else if (MID == M_128X64) begin : g_m
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(maddr),
              .wd_in  (wdata_pad[w*MW+:MW]),
              .rd_out (tile_rdata[d][w*MW+:MW])
          );
        end
      end
    end

    // Output select: the tile of the last read, updated only by a read so that o_rdata
    // holds with the macros' outputs until the next read.
    if (ND > 1) begin : g_rsel
      logic [SW-1:0] rsel_r;
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          rsel_r <= tsel;
        end
      end
      assign o_rdata = tile_rdata[rsel_r][WIDTH-1:0];
    end else begin : g_rsel_none
      assign o_rdata = tile_rdata[0][WIDTH-1:0];
    end

    if (MID >= NUM_MACROS) begin : g_no_macro
      $error("ri_ram_1p: no fakeram tiling within MAX_DEPTH_TILES for this size");
    end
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
