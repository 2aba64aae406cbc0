// ri_axi_mgr_bfm: a simple AXI manager used only by the agent sanity test (no DUT). It
// issues random legal INCR bursts on several IDs, checks every read beat against a shadow
// of the memory (per-ID order, any order across IDs) and counts write responses. Reads
// and writes use disjoint regions, so the expected data never races a write.
class ri_axi_mgr_bfm;
  typedef virtual ri_axi_if #(.WB(WB)) vif_t;

  typedef struct {
    longint unsigned addr;
    int              len;
    int              beat;
  } rd_s;

  vif_t            vif;
  ri_sparse_mem    shadow;
  rd_s             exp_rd[16][$];
  int              rd_out;
  int              wr_out;
  int              max_rd;
  int              max_wr;
  int              n_rd_left;
  int              n_wr_left;
  int              n_rd_done;
  int              n_wr_done;
  int              n_beats;
  // current address / data phases
  bit              ar_on;
  bit              aw_on;
  bit              w_on;
  bit              w_loaded;
  longint unsigned w_addr;
  int              w_len;
  int              w_beat;
  longint unsigned rd_lo;
  longint unsigned wr_lo;
  int              region = 16384;

  function new(vif_t v, ri_sparse_mem s, int mrd, int mwr);
    vif = v;
    shadow = s;
    max_rd = mrd;
    max_wr = mwr;
  endfunction

  function void burst(longint unsigned lo, output longint unsigned a, output int len);
    len = $urandom_range(15);
    a = lo + $urandom_range(region - 16 * WBY - 1);
    if ($urandom_range(1)) a &= ~longint'(WBY - 1);
    // shorten the burst at a 4 KiB boundary
    while ((a >> 12) != (((a & ~longint'(WBY - 1)) + (len + 1) * WBY - 1) >> 12)) len--;
  endfunction

  task run(int n_rd, int n_wr);
    n_rd_left = n_rd;
    n_wr_left = n_wr;
    vif.arvalid <= 0;
    vif.awvalid <= 0;
    vif.wvalid <= 0;
    vif.rready <= 0;
    vif.bready <= 0;
    while (n_rd_done < n_rd || n_wr_done < n_wr) begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) continue;
      step();
    end
    vif.arvalid <= 0;
    vif.awvalid <= 0;
    vif.wvalid <= 0;
  endtask

  function void step();
    // handshakes of the ended cycle
    if (vif.arvalid && vif.arready) ar_on = 0;
    if (vif.awvalid && vif.awready) aw_on = 0;
    if (vif.wvalid && vif.wready) begin
      w_beat++;
      w_loaded = 0;
      if (w_beat > w_len) w_on = 0;
    end
    if (vif.rvalid && vif.rready) begin
      int id = vif.rid;
      n_beats++;
      if (exp_rd[id].size() == 0) ri_log::error($sformatf("BFM: R on idle ID %0d", id));
      else begin
        rd_s r = exp_rd[id][0];
        longint unsigned ba = (r.addr & ~longint'(WBY - 1)) + r.beat * WBY;
        for (int j = 0; j < WBY; j++)
          if (vif.rdata[8*j +: 8] != shadow.rd(ba + j)) begin
            ri_log::error($sformatf("BFM: read %010h lane %0d = %02h, expected %02h", ba, j,
                                    vif.rdata[8*j +: 8], shadow.rd(ba + j)));
            break;
          end
        if (vif.rlast != (r.beat == r.len)) ri_log::error("BFM: RLAST misplaced");
        exp_rd[id][0].beat++;
        if (r.beat == r.len) begin
          void'(exp_rd[id].pop_front());
          rd_out--;
          n_rd_done++;
        end
      end
    end
    if (vif.bvalid && vif.bready) begin
      wr_out--;
      n_wr_done++;
      if (vif.bresp != 0) ri_log::error("BFM: write error response");
    end
    // next address phases
    if (!ar_on && n_rd_left > 0 && rd_out < max_rd && $urandom_range(3) != 0) begin
      rd_s r;
      int id = 2 + $urandom_range(3);
      burst(rd_lo, r.addr, r.len);
      r.beat = 0;
      exp_rd[id].push_back(r);
      rd_out++;
      n_rd_left--;
      ar_on = 1;
      vif.arid <= 4'(id);
      vif.araddr <= r.addr;
      vif.arlen <= 8'(r.len);
      vif.arsize <= 3'($clog2(WBY));
      vif.arburst <= AXI_BURST_INCR;
      vif.arcache <= 0;
      vif.arprot <= 0;
    end
    vif.arvalid <= ar_on;
    if (!aw_on && !w_on && n_wr_left > 0 && wr_out < max_wr && $urandom_range(3) != 0) begin
      int id = 4 + $urandom_range(1);
      burst(wr_lo, w_addr, w_len);
      w_beat = 0;
      wr_out++;
      n_wr_left--;
      aw_on = 1;
      w_on = 1;
      vif.awid <= 4'(id);
      vif.awaddr <= w_addr;
      vif.awlen <= 8'(w_len);
      vif.awsize <= 3'($clog2(WBY));
      vif.awburst <= AXI_BURST_INCR;
      vif.awcache <= 0;
      vif.awprot <= 0;
    end
    vif.awvalid <= aw_on;
    if (w_on && !w_loaded) begin
      bit [WB-1:0] d;
      bit [WBY-1:0] st;
      longint unsigned ba = (w_addr & ~longint'(WBY - 1)) + w_beat * WBY;
      for (int j = 0; j < WBY; j++) begin
        d[8*j +: 8] = 8'($urandom);
        st[j] = (w_beat > 0 || j >= int'(w_addr % WBY)) && ($urandom_range(7) != 0);
        if (st[j]) shadow.wr(ba + j, d[8*j +: 8]);
      end
      // the beat is held until accepted
      w_loaded = 1;
      vif.wdata <= d;
      vif.wstrb <= st;
      vif.wpoison <= 0;
      vif.wlast <= (w_beat == w_len);
    end
    vif.wvalid <= w_on && w_loaded;
    vif.rready <= $urandom_range(4) != 0;
    vif.bready <= $urandom_range(4) != 0;
  endfunction
endclass
