// ri_bsch_penc: priority encoder of one 4 x 4 tile. Element e (= 4r + c) is present when
// pattern bit 15 - e is set. Output j is the element index of the j-th present element
// in ascending element order (the bitmap order of the values), so value j of the tile
// pairs with row o_elem[j][3:2] and column o_elem[j][1:0]; outputs beyond the
// non-zero count are zero. o_present is the pattern in element order and o_row_base[r]
// the number of non-zeros in rows below r (the value index of row r's first non-zero).
// Built as a prefix count of the present bits followed by a one-hot scatter (the
// compaction network of the reference's bitmap scheduler).
// Combinational, no handshake.
module ri_bsch_penc
  import ri_cfg_pkg::*;
  import ri_bsch_pkg::*;
(
    input  logic [TILE_ELEMS-1:0]             i_pattern,   // tile bitmap
    output logic [TILE_ELEMS-1:0][ELEM_W-1:0] o_elem,      // element index per non-zero
    output logic [TILE_ELEMS-1:0]             o_present,   // element e present
    output logic [  TILE_DIM-1:0][VIDX_W-1:0] o_row_base,  // non-zeros below row r
    output logic [           4:0]             o_count      // non-zeros
);

  logic [TILE_ELEMS-1:0]      present;
  logic [  TILE_ELEMS:0][4:0] nz_below;  // present elements below index e

  // Element order is the reverse of the bit order.
  for (genvar e = 0; e < TILE_ELEMS; e++) begin : g_present
    assign present[e] = i_pattern[TILE_ELEMS-1-e];
  end

  assign nz_below[0] = '0;
  for (genvar e = 0; e < TILE_ELEMS; e++) begin : g_prefix
    assign nz_below[e+1] = nz_below[e] + 5'(present[e]);
  end

  // Present element e goes to output position nz_below[e].
  always_comb begin
    o_elem = '0;
    for (int j = 0; j < TILE_ELEMS; j++) begin
      for (int e = 0; e < TILE_ELEMS; e++) begin
        if (present[e] && nz_below[e] == 5'(j)) begin
          o_elem[j] = o_elem[j] | ELEM_W'(e);
        end
      end
    end
  end

  assign o_count   = nz_below[TILE_ELEMS];
  assign o_present = present;
  for (genvar r = 0; r < TILE_DIM; r++) begin : g_row_base
    assign o_row_base[r] = VIDX_W'(nz_below[TILE_DIM*r]);
  end

endmodule
