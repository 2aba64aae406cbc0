// ri_ram_1r1w: synchronous RAM wrapper with one read and one write port on one clock.
// A read (i_re) returns mem[i_raddr] on o_rdata one cycle later and o_rdata holds until
// the next read; a write (i_we) stores i_wdata at i_waddr. A read of the address being
// written in the same cycle returns the OLD word. No reset and no initial contents.
// Latency: one cycle read. Callers register o_rdata before ECC decode.
// Technology mapping: an array of more than MACRO_MIN_BITS bits is tiled from ASAP7
// fakeregfile macros (g_macro: 1R1W, both macro clocks on i_clk), chosen by
// macro_pick(): ND depth tiles selected by the high address bits (read and write tile
// decoded separately), the read's tile kept in a register for the output select, and
// NW macros side by side with the write mask set, so a write writes the whole word.
// Smaller arrays stay flops (g_flops) unless FORCE_MACRO asks for macros (a caller whose
// array is split for port reasons keeps the macros of the whole). Under FORMAL the macro
// branch keeps a behavioural array: proofs take this contract as given, simulation
// checks the tiling.
module ri_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit FORCE_MACRO = 1'b0,  // macros even at or below MACRO_MIN_BITS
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
  localparam bit USE_MACRO = FORCE_MACRO || (WIDTH * DEPTH) > MACRO_MIN_BITS;

  // ------------------------------------------------------------ macro candidates
  // ASAP7 fakeregfile macros: words, bits and Liberty area (um2 x 1000). The deepest
  // tiling allowed is MAX_DEPTH_TILES, so that the read data path is the macro's
  // clock-to-output delay and one 4:1 select before the caller's register.
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned MAX_DEPTH_TILES = 4;
  localparam int unsigned M_128X64 = 0;
  localparam int unsigned M_64X64 = 1;
  localparam int unsigned M_32X46 = 2;
  localparam int unsigned MACRO_WORDS[NUM_MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_BITS[NUM_MACROS] = '{64, 64, 46};
  localparam longint unsigned MACRO_AREA[NUM_MACROS] = '{275188, 229324, 82413};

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
`ifdef FORMAL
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
`else
    localparam int unsigned MID = macro_pick(WIDTH, DEPTH);
    localparam int unsigned MD = MACRO_WORDS[MID];  // words per macro
    localparam int unsigned MW = MACRO_BITS[MID];  // bits per macro
    localparam int unsigned ND = (DEPTH + MD - 1) / MD;  // depth tiles
    localparam int unsigned NW = (WIDTH + MW - 1) / MW;  // width tiles
    localparam int unsigned TW = NW * MW;  // bits of one depth tile, with padding
    localparam int unsigned MAW = $clog2(MD);  // macro address bits
    localparam int unsigned SW = (ND > 1) ? $clog2(ND) : 1;  // depth tile select bits

    logic [MAW-1:0]         mraddr;  // read word address inside a macro
    logic [MAW-1:0]         mwaddr;  // write word address inside a macro
    logic [ SW-1:0]         rtsel;  // depth tile of i_raddr
    logic [ SW-1:0]         wtsel;  // depth tile of i_waddr
    logic [ TW-1:0]         wdata_pad;  // write data, padding bits zero
    logic [ ND-1:0][TW-1:0] tile_rdata;  // read data of each depth tile

    assign wdata_pad = TW'(i_wdata);
    if (ND > 1) begin : g_tsel
      assign mraddr = i_raddr[MAW-1:0];
      assign mwaddr = i_waddr[MAW-1:0];
      assign rtsel  = SW'(i_raddr[AW-1:MAW]);
      assign wtsel  = SW'(i_waddr[AW-1:MAW]);
    end else begin : g_tsel_none
      assign mraddr = MAW'(i_raddr);
      assign mwaddr = MAW'(i_waddr);
      assign rtsel  = '0;
      assign wtsel  = '0;
    end

    for (genvar d = 0; d < ND; d++) begin : g_row
      logic ren;  // this depth tile is read
      logic wen;  // this depth tile is written
      assign ren = i_re && (rtsel == SW'(d));
      assign wen = i_we && (wtsel == SW'(d));
      for (genvar w = 0; w < NW; w++) begin : g_col
        if (MID == M_128X64) begin : g_m
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (mraddr),
              .rdata_out(tile_rdata[d][w*MW+:MW]),
              .wclk     (i_clk),
              .wen_in   (wen),
              .waddr_in (mwaddr),
              .wdata_in (wdata_pad[w*MW+:MW]),
              .wmask_in ('1)
          );
        end else if (MID == M_64X64) begin : g_m
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (mraddr),
              .rdata_out(tile_rdata[d][w*MW+:MW]),
              .wclk     (i_clk),
              .wen_in   (wen),
              .waddr_in (mwaddr),
              .wdata_in (wdata_pad[w*MW+:MW]),
              .wmask_in ('1)
          );
        end else if (MID == M_32X46) begin : g_m
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (mraddr),
              .rdata_out(tile_rdata[d][w*MW+:MW]),
              .wclk     (i_clk),
              .wen_in   (wen),
              .waddr_in (mwaddr),
              .wdata_in (wdata_pad[w*MW+:MW]),
              .wmask_in ('1)
          );
        end
      end
    end

    // Output select: the tile of the last read, updated only by a read so that o_rdata
    // holds with the macros' outputs until the next read.
    if (ND > 1) begin : g_rsel
      logic [SW-1:0] rsel_r;
      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rsel_r <= rtsel;
        end
      end
      assign o_rdata = tile_rdata[rsel_r][WIDTH-1:0];
    end else begin : g_rsel_none
      assign o_rdata = tile_rdata[0][WIDTH-1:0];
    end

`ifndef SYNTHESIS
    // Word view of the tiled array and of the read register, for testbenches that look
    // at the stored words (the same names as in g_flops).
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;
    for (genvar e = 0; e < DEPTH; e++) begin : g_view
      logic [TW-1:0] word;
      for (genvar w = 0; w < NW; w++) begin : g_col
        assign word[w*MW+:MW] = g_row[e/MD].g_col[w].g_m.u_macro.mem[e%MD];
      end
      assign mem_r[e] = word[WIDTH-1:0];
    end
    assign rdata_r = o_rdata;
`endif

    if (MID >= NUM_MACROS) begin : g_no_macro
      $error("ri_ram_1r1w: no fakeregfile tiling within MAX_DEPTH_TILES for this size");
    end
`endif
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
