// ri_err_map: external address ranges that answer with an error. Shared by the AXI memory
// agent (which applies them) and the reference model (which predicts their effect).
class ri_err_map;
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;   // inclusive
    bit [1:0]        resp; // SLVERR or DECERR; OKAY for a poison-only range
    bit              poison;
  } range_s;

  range_s rd[$];
  range_s wr[$];

  function void add_rd(longint unsigned lo, longint unsigned hi, bit [1:0] resp, bit poison);
    rd.push_back('{lo: lo, hi: hi, resp: resp, poison: poison});
  endfunction

  function void add_wr(longint unsigned lo, longint unsigned hi, bit [1:0] resp);
    wr.push_back('{lo: lo, hi: hi, resp: resp, poison: 0});
  endfunction

  function void clear();
    rd.delete();
    wr.delete();
  endfunction

  // Response of a read beat covering bytes [a, a + n).
  function bit [1:0] rd_resp(longint unsigned a, int n);
    foreach (rd[i]) if (a <= rd[i].hi && a + n - 1 >= rd[i].lo && rd[i].resp != 0)
      return rd[i].resp;
    return 2'b00;
  endfunction

  // RPOISON of the 64-bit lane holding byte a.
  function bit rd_poison(longint unsigned a);
    longint unsigned l = a & ~longint'(7);
    foreach (rd[i]) if (l <= rd[i].hi && l + 7 >= rd[i].lo && rd[i].poison) return 1'b1;
    return 1'b0;
  endfunction

  function bit [1:0] wr_resp(longint unsigned a, int n);
    foreach (wr[i]) if (a <= wr[i].hi && a + n - 1 >= wr[i].lo) return wr[i].resp;
    return 2'b00;
  endfunction
endclass
