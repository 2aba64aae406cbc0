// ri_dma_burst_split: cuts each row's external beats into INCR bursts of at most
// MAX_BURST beats that never cross a 4 KiB page. One burst per cycle; the first burst of
// a row is cut straight from the input row, so single-burst rows stream one per cycle.
// Input handshake i_row_valid/o_row_ready (row popped with its first burst); output
// o_burst_valid/i_burst_ready from a register stage. i_flush empties the stage.
module ri_dma_burst_split
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_VISION,
    localparam int unsigned NBY = CFG.WORD_BITS / 8,
    localparam int unsigned BW  = $clog2(NBY),
    localparam int unsigned PGW = $clog2(PAGE_BYTES) - BW,  // beat index within a page
    localparam int unsigned PAW = AXI_AW - BW               // beat address
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_flush,
    // rows
    input  logic       i_row_valid,
    output logic       o_row_ready,
    input  dma_row_t   i_row,
    // bursts
    output logic       o_burst_valid,
    input  logic       i_burst_ready,
    output dma_burst_t o_burst,
    output logic       o_idle
);

  // Remainder of a row whose first burst has gone.
  logic                   rest_valid_r;
  logic                   rest_valid_nxt;
  logic       [  PAW-1:0] rest_beat_addr_r;
  logic       [BEATW-1:0] rest_beats_r;
  logic                   rest_last_r;
  // output stage
  logic                   out_valid_r;
  dma_burst_t             out_r;

  // Current cut source: the remainder if any, else the input row.
  logic                   src_valid;
  logic       [  PAW-1:0] src_beat_addr;
  logic       [BEATW-1:0] src_beats;
  logic                   src_last;
  logic       [    PGW:0] page_left;  // beats to the end of the page, 1..page beats
  logic       [BEATW-1:0] cut;  // beats of this burst
  logic                   cut_all;  // this burst ends the row
  logic                   load;  // output stage takes a new burst
  logic                   take;  // a burst is cut this cycle

  assign src_valid     = rest_valid_r || i_row_valid;
  assign src_beat_addr = rest_valid_r ? rest_beat_addr_r : i_row.ext_addr[AXI_AW-1:BW];
  assign src_beats     = rest_valid_r ? rest_beats_r : i_row.ext_beats;
  assign src_last      = rest_valid_r ? rest_last_r : i_row.last;

  // ---------------------------------------------------------------- burst length
  always_comb begin
    page_left = (PGW + 1)'(1 << PGW) - (PGW + 1)'(src_beat_addr[PGW-1:0]);
    cut       = src_beats;
    if (cut > BEATW'(MAX_BURST)) begin
      cut = BEATW'(MAX_BURST);
    end
    if (cut > BEATW'(page_left)) begin
      cut = BEATW'(page_left);
    end
  end

  assign cut_all     = (cut == src_beats);
  assign load        = !out_valid_r || i_burst_ready;
  assign take        = load && src_valid;
  assign o_row_ready = take && !rest_valid_r;

  // ---------------------------------------------------------------- remainder
  always_comb begin
    rest_valid_nxt = rest_valid_r;
    if (take) begin
      rest_valid_nxt = !cut_all;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rest_valid_r <= 1'b0;
    end else begin
      rest_valid_r <= rest_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && !cut_all) begin
      rest_beat_addr_r <= src_beat_addr + PAW'(cut);
      rest_beats_r     <= src_beats - cut;
      rest_last_r      <= src_last;
    end
  end

  // ---------------------------------------------------------------- output stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else if (load) begin
      out_valid_r <= src_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      out_r.addr <= {src_beat_addr, BW'(0)};
      out_r.len  <= BLENW'(cut - BEATW'(1));
      out_r.last <= src_last && cut_all;
    end
  end

  assign o_burst_valid = out_valid_r;
  assign o_burst       = out_r;
  assign o_idle        = !out_valid_r && !rest_valid_r;

  logic unused_row;
  assign unused_row = ^{i_row.spm_addr, i_row.bytes, i_row.spm_words, i_row.ext_addr[BW-1:0]};

`ifndef SYNTHESIS
  a_burst_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_burst_valid && !i_burst_ready |=> o_burst_valid && $stable(
      o_burst
  ));
  // A burst never crosses a 4 KiB page.
  a_no_page_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_burst_valid |-> (13'(o_burst.addr[11:0]) + (13'(o_burst.len) + 13'd1) * 13'(NBY))
                      <= 13'(PAGE_BYTES));
  a_cut_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (cut != '0) && (cut <= BEATW'(MAX_BURST)));
`endif

endmodule
