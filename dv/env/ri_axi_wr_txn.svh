// ri_axi_wr_txn: one write burst as observed on the bus: address, every strobed byte with
// its poison, and the cycles of its address, last data beat and response.
class ri_axi_wr_txn;
  int              id;
  longint unsigned addr;
  int              len;
  bit [7:0]        bytes[longint unsigned];
  bit              pois[longint unsigned];
  longint          t_aw;
  longint          t_wlast;
  longint          t_b = -1;
  bit [1:0]        bresp;
  int              epoch;   // reset epoch the burst was issued in
endclass
