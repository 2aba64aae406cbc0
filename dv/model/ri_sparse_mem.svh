// ri_sparse_mem: sparse byte-addressed memory with one poison flag per byte. Used as the
// AXI memory agent's storage and as the reference model's copy of external memory.
// Bytes never written read as a fixed function of their address, so every read is defined.
class ri_sparse_mem;
  bit [7:0] data[longint unsigned];
  bit       pois[longint unsigned];

  function bit [7:0] fill(longint unsigned a);
    bit [31:0] h;
    h = a[31:0] * 32'h9E37_79B1 ^ a[39:32];
    return h[23:16];
  endfunction

  function bit [7:0] rd(longint unsigned a);
    if (data.exists(a)) return data[a];
    return fill(a);
  endfunction

  function bit rd_pois(longint unsigned a);
    if (pois.exists(a)) return pois[a];
    return 1'b0;
  endfunction

  function void wr(longint unsigned a, bit [7:0] v, bit p = 1'b0);
    data[a] = v;
    if (p) pois[a] = 1'b1;
    else if (pois.exists(a)) pois.delete(a);
  endfunction

  function bit written(longint unsigned a);
    return data.exists(a);
  endfunction

  function void wr32(longint unsigned a, bit [31:0] v);
    for (int i = 0; i < 4; i++) wr(a + i, v[8*i +: 8]);
  endfunction

  function bit [31:0] rd32(longint unsigned a);
    bit [31:0] v;
    for (int i = 0; i < 4; i++) v[8*i +: 8] = rd(a + i);
    return v;
  endfunction

  function void wr_bytes(longint unsigned a, byte unsigned b[]);
    foreach (b[i]) wr(a + i, b[i]);
  endfunction

  // Deep copy (the model runs on a copy of the initial image).
  function ri_sparse_mem copy();
    ri_sparse_mem c = new();
    c.data = data;
    c.pois = pois;
    return c;
  endfunction
endclass
