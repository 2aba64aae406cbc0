// ri_wsd_tq: tile queue of the weight stream decoder. A circular buffer of DEPTH tiles
// with up to TPC tiles pushed and up to TPC popped per cycle, in order. Push: a prefix
// mask, taken only while o_push_ready (room for TPC tiles). Pop: o_valid shows the
// oldest min(held, TPC) tiles as a prefix; i_ready takes every valid tile.
// i_flush empties the queue. Latency: push to pop one cycle. Each tile is stored with
// an even-parity bit over its data field (values, poison) and one over its control
// field; o_dperr / o_cperr flag an offered tile whose field fails its check.
// Storage is NB = 2^ceil(log2 TPC) banks of DEPTH/NB tiles, queue position i in bank
// i mod NB, so each bank takes at most one tile per cycle through an NB:1 rotation and
// each output reads one bank row (DEPTH/NB:1) and rotates (NB:1), instead of a DEPTH:1
// read and a TPC:1 write select per tile.
module ri_wsd_tq
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  int unsigned TPC   = 4,
    parameter  int unsigned DEPTH = 8,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic              i_clk,         // clock
    input  logic              i_rst_n,       // synchronous reset, active low
    input  logic              i_flush,       // drop every tile
    // push side
    input  logic  [  TPC-1:0] i_push_mask,   // tiles pushed, a prefix
    input  tile_t [  TPC-1:0] i_push_tiles,  // tiles
    output logic              o_push_ready,  // room for TPC tiles
    // pop side
    output logic  [  TPC-1:0] o_valid,       // oldest tiles, a prefix
    output tile_t [  TPC-1:0] o_tiles,       // tiles
    input  logic              i_ready,       // every valid tile is taken
    output logic  [  TPC-1:0] o_dperr,       // offered tile failed its data-field check
    output logic  [  TPC-1:0] o_cperr,       // offered tile failed its control-field check
    // error injection (FIFO ID 3): flip a parity bit of this push's first tile
    input  logic              i_inj_data,    // data field
    input  logic              i_inj_ctrl,    // control field
    // status
    output logic  [CNT_W-1:0] o_count        // tiles held
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned NBW = (TPC > 1) ? $clog2(TPC) : 0;  // bank index bits
  localparam int unsigned NB = 1 << NBW;  // banks
  localparam int unsigned ROWS = DEPTH / NB;  // tiles per bank

  // Stored tile with an even-parity bit per field. Data field: the values and their
  // poison; control field: everything else (pattern, count, column, entry, markers).
  typedef struct packed {
    logic  dpar;
    logic  cpar;
    tile_t tile;
  } tq_ent_t;

  /* verilator lint_off UNUSEDSIGNAL */  // each function takes the fields of its parity
  function automatic logic tile_dpar(input tile_t t);
    return ^{t.vals, t.poison};
  endfunction
  function automatic logic tile_cpar(input tile_t t);
    return ^{t.pattern, t.count, t.tcol, t.entry, t.seg_last, t.gend, t.job_last, t.pg_last,
             t.buf_id, t.bank};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  tq_ent_t mem_r[NB][ROWS];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] n_push;
  logic [CNT_W-1:0] n_pop;
  tq_ent_t [NB-1:0] bank_rd;  // per bank: the tile of the oldest NB positions it holds
  tq_ent_t [TPC-1:0] push_ent;

  always_comb begin
    for (int k = 0; k < TPC; k++) begin
      push_ent[k].tile = i_push_tiles[k];
      push_ent[k].dpar = tile_dpar(i_push_tiles[k]) ^ ((k == 0) && i_inj_data);
      push_ent[k].cpar = tile_cpar(i_push_tiles[k]) ^ ((k == 0) && i_inj_ctrl);
    end
  end

  assign o_push_ready = (32'(count_r) + TPC <= DEPTH);

  always_comb begin
    n_push = '0;
    n_pop  = '0;
    for (int k = 0; k < TPC; k++) begin
      n_push = n_push + CNT_W'(i_push_mask[k] && o_push_ready);
      n_pop  = n_pop + CNT_W'(o_valid[k] && i_ready);
    end
  end

  // Position of a bank among the next NB queue positions from a pointer.
  function automatic logic [PTR_W-1:0] bank_pos(input logic [PTR_W-1:0] ptr,
                                                input logic [PTR_W-1:0] b);
    return ptr + ((b - ptr) & PTR_W'(NB - 1));
  endfunction

  for (genvar b = 0; b < NB; b++) begin : g_bank
    /* verilator lint_off UNUSEDSIGNAL */  // the low bits of a position are the bank
    logic    [PTR_W-1:0] rpos;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    [PTR_W-1:0] wpos;
    logic    [PTR_W-1:0] wk;
    logic                we;
    tq_ent_t             wtile;

    assign rpos = bank_pos(rd_ptr_r, PTR_W'(b));
    assign wpos = bank_pos(wr_ptr_r, PTR_W'(b));
    assign wk   = wpos - wr_ptr_r;  // push tile that falls into this bank

    always_comb begin
      we    = 1'b0;
      wtile = push_ent[0];
      for (int k = 0; k < TPC; k++) begin
        if (wk == PTR_W'(k)) begin
          we    = i_push_mask[k] && o_push_ready && !i_flush;
          wtile = push_ent[k];
        end
      end
    end

    if (ROWS > 1) begin : g_rows
      assign bank_rd[b] = mem_r[b][rpos[PTR_W-1:NBW]];
      always_ff @(posedge i_clk) begin
        if (we) begin
          mem_r[b][wpos[PTR_W-1:NBW]] <= wtile;
        end
      end
    end else begin : g_row
      assign bank_rd[b] = mem_r[b][0];
      always_ff @(posedge i_clk) begin
        if (we) begin
          mem_r[b][0] <= wtile;
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < TPC; k++) begin
      logic    [PTR_W-1:0] pos;
      tq_ent_t             ent;
      pos        = rd_ptr_r + PTR_W'(k);
      o_valid[k] = (32'(count_r) > k);
      ent        = bank_rd[0];
      for (int b = 0; b < NB; b++) begin
        if ((pos & PTR_W'(NB - 1)) == PTR_W'(b)) begin
          ent = bank_rd[b];
        end
      end
      o_tiles[k] = ent.tile;
      o_dperr[k] = tile_dpar(ent.tile) != ent.dpar;
      o_cperr[k] = tile_cpar(ent.tile) != ent.cpar;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_r + PTR_W'(n_pop);
      wr_ptr_r <= wr_ptr_r + PTR_W'(n_push);
      count_r  <= count_r + n_push - n_pop;
    end
  end

  assign o_count = count_r;

  // ------------------------------------------------------------ parameter checks
  if ((DEPTH & (DEPTH - 1)) != 0 || DEPTH < 2 * TPC || DEPTH < 2 * NB) begin : g_depth_check
    $error("ri_wsd_tq: DEPTH must be a power of two of at least 2 * TPC");
  end

`ifndef SYNTHESIS
  a_push_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_push_mask & (i_push_mask + 1'b1)) == '0))
  else $error("ri_wsd_tq: pushed tiles not a prefix");
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH)
  else $error("ri_wsd_tq: count beyond depth");
  a_pop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[0] |-> !$isunknown(
      o_tiles[0].count
  ))
  else $error("ri_wsd_tq: popped tile unknown");
`endif

endmodule
