// ri_axi_monitor: passive protocol checker and recorder of the AXI manager port. Checks:
// INCR bursts only, at most 16 beats, full-width beats, no 4 KiB crossing, valid held and
// payload stable until ready, W beat count = AWLEN+1 with WLAST on the last beat, no
// strobe below the start address, no response for an ID with nothing outstanding, and
// outstanding reads and writes within the configuration's limits. Records every write
// burst (ri_axi_wr_txn) and read burst address for the scoreboard and performance figures.
class ri_axi_monitor;
  typedef virtual ri_axi_if #(.WB(WB)) vif_t;

  vif_t vif;
  int max_rd;
  int max_wr;
  longint cyc;
  int epoch;
  bit in_reset = 1;
  // outstanding tracking
  int rd_out;
  int wr_out;
  int rd_out_id[16];
  int rd_peak;
  int wr_peak;
  ri_axi_wr_txn aw_pend[$];  // address accepted, data not complete
  ri_axi_wr_txn b_pend[16][$];  // complete, waiting for B
  int w_beats;  // beats of the burst at the head of aw_pend
  bit [WB-1:0] w_early_data[$];
  bit [WBY-1:0] w_early_strb[$];
  bit [NSUB-1:0] w_early_pois[$];
  bit w_early_last[$];
  ri_axi_wr_txn wr_log[$];
  longint ar_log_t[$];
  longint unsigned ar_log_addr[$];
  int ar_log_id[$];
  longint r_beats;  // R beats transferred
  longint r_busy_cycles;  // cycles with rvalid & rready
  longint r_beats_id[16];  // R beats per ID
  longint r_first_id[16];  // cycle of the first / last R beat per ID (-1 none yet)
  longint r_last_id[16];
  longint rl_log_t[$];  // every RLAST handshake: cycle, ID, response of that beat
  int rl_log_id[$];
  int r_err_log_id[$];  // every R beat with an error response or RPOISON: cycle, ID
  bit log_r_beats;  // when set, every R beat's cycle and ID are logged below
  longint r_beat_t[$];
  int r_beat_id[$];
  longint r_err_log_t[$];
  // previous-cycle state for stability checks
  bit ar_wait;
  bit aw_wait;
  bit w_wait;
  bit [AXI_IDW+AXI_AW+8-1:0] ar_prev;
  bit [AXI_IDW+AXI_AW+8-1:0] aw_prev;
  bit [WB-1:0] w_prev;
  int n_err;
  bit trace;  // +AXI_TRACE prints every address phase and response

  function new(vif_t v, int mrd, int mwr);
    vif    = v;
    max_rd = mrd;
    max_wr = mwr;
    trace  = $test$plusargs("AXI_TRACE");
    foreach (r_first_id[i]) begin
      r_first_id[i] = -1;
      r_last_id[i]  = -1;
    end
  endfunction

  function void err(string m);
    n_err++;
    ri_log::error({"AXI protocol: ", m});
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  function void on_reset();
    rd_out = 0;
    wr_out = 0;
    foreach (rd_out_id[i]) rd_out_id[i] = 0;
    aw_pend.delete();
    foreach (b_pend[i]) b_pend[i].delete();
    w_beats = 0;
    w_early_data.delete();
    w_early_strb.delete();
    w_early_pois.delete();
    w_early_last.delete();
    ar_wait = 0;
    aw_wait = 0;
    w_wait  = 0;
  endfunction

  // Checks of an address phase shared by AR and AW.
  function void check_addr(string ch, longint unsigned a, int len, int size, int burst);
    longint unsigned base = a & ~longint'(WBY - 1);
    longint unsigned last = base + (len + 1) * WBY - 1;
    if (burst != AXI_BURST_INCR) err($sformatf("%s burst type %0d is not INCR", ch, burst));
    if (len > 15) err($sformatf("%s len %0d above 16 beats", ch, len + 1));
    if ((1 << size) != WBY) err($sformatf("%s size %0d is not the bus width", ch, size));
    if ((a >> 12) != (last >> 12))
      err($sformatf("%s burst at %010h len %0d crosses 4 KiB", ch, a, len + 1));
  endfunction

  function void step();
    cyc++;
    if (vif.rst_n !== 1'b1) begin
      // a new epoch starts at every reset after the first: traffic before it is not judged
      if (!in_reset) epoch++;
      in_reset = 1;
      on_reset();
      return;
    end
    in_reset = 0;
    if ($isunknown({vif.arvalid, vif.awvalid, vif.wvalid, vif.rready, vif.bready}))
      err("X on a valid or ready");
    // ---- AR
    if (ar_wait && !(vif.arvalid === 1'b1)) err("ARVALID dropped before ARREADY");
    if (ar_wait && {vif.arid, vif.araddr, vif.arlen} != ar_prev)
      err("AR payload changed before ARREADY");
    if (vif.arvalid === 1'b1) begin
      ar_wait = !(vif.arready === 1'b1);
      ar_prev = {vif.arid, vif.araddr, vif.arlen};
    end else ar_wait = 0;
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      check_addr("AR", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
      rd_out++;
      rd_out_id[vif.arid]++;
      if (rd_out > rd_peak) rd_peak = rd_out;
      if (rd_out > max_rd) err($sformatf("%0d reads outstanding, limit %0d", rd_out, max_rd));
      if (trace)
        ri_log::info($sformatf("AXI AR id %0d addr %010h len %0d", vif.arid, vif.araddr, vif.arlen
                     ));
      ar_log_t.push_back(cyc);
      ar_log_addr.push_back(vif.araddr);
      ar_log_id.push_back(vif.arid);
    end
    // ---- R
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
      r_busy_cycles++;
      r_beats++;
      r_beats_id[vif.rid]++;
      if (r_first_id[vif.rid] < 0) r_first_id[vif.rid] = cyc;
      r_last_id[vif.rid] = cyc;
      if (log_r_beats) begin
        r_beat_t.push_back(cyc);
        r_beat_id.push_back(vif.rid);
      end
      if (vif.rlast) begin
        rl_log_t.push_back(cyc);
        rl_log_id.push_back(vif.rid);
      end
      if (vif.rresp != 0 || vif.rpoison != 0) begin
        r_err_log_t.push_back(cyc);
        r_err_log_id.push_back(vif.rid);
      end
      if (rd_out_id[vif.rid] == 0)
        err($sformatf("R beat for ID %0d with no read outstanding", vif.rid));
      else if (vif.rlast) begin
        rd_out_id[vif.rid]--;
        rd_out--;
      end
    end
    // ---- AW
    if (aw_wait && !(vif.awvalid === 1'b1)) err("AWVALID dropped before AWREADY");
    if (aw_wait && {vif.awid, vif.awaddr, vif.awlen} != aw_prev)
      err("AW payload changed before AWREADY");
    if (vif.awvalid === 1'b1) begin
      aw_wait = !(vif.awready === 1'b1);
      aw_prev = {vif.awid, vif.awaddr, vif.awlen};
    end else aw_wait = 0;
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      ri_axi_wr_txn t = new();
      check_addr("AW", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      t.id   = vif.awid;
      t.addr = vif.awaddr;
      t.len  = vif.awlen;
      t.t_aw = cyc;
      if (trace)
        ri_log::info($sformatf("AXI AW id %0d addr %010h len %0d", vif.awid, vif.awaddr, vif.awlen
                     ));
      t.epoch = epoch;
      aw_pend.push_back(t);
      wr_out++;
      if (wr_out > wr_peak) wr_peak = wr_out;
      if (wr_out > max_wr) err($sformatf("%0d writes outstanding, limit %0d", wr_out, max_wr));
    end
    // ---- W
    if (w_wait && !(vif.wvalid === 1'b1)) err("WVALID dropped before WREADY");
    if (w_wait && vif.wdata != w_prev) err("W data changed before WREADY");
    if (vif.wvalid === 1'b1) begin
      w_wait = !(vif.wready === 1'b1);
      w_prev = vif.wdata;
    end else w_wait = 0;
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      w_early_data.push_back(vif.wdata);
      w_early_strb.push_back(vif.wstrb);
      w_early_pois.push_back(vif.wpoison);
      w_early_last.push_back(vif.wlast);
    end
    take_w();
    // ---- B
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      if (b_pend[vif.bid].size() == 0)
        err($sformatf("B for ID %0d with no write waiting", vif.bid));
      else begin
        ri_axi_wr_txn t = b_pend[vif.bid].pop_front();
        t.t_b   = cyc;
        t.bresp = vif.bresp;
        if (trace)
          ri_log::info($sformatf("AXI B id %0d resp %0d for %010h", vif.bid, vif.bresp, t.addr));
        wr_out--;
      end
    end
  endfunction

  // Matches W beats (which may precede their address) to the oldest open AW.
  function void take_w();
    while (aw_pend.size() != 0 && w_early_data.size() != 0) begin
      ri_axi_wr_txn               t = aw_pend[0];
      bit              [  WB-1:0] d = w_early_data.pop_front();
      bit              [ WBY-1:0] s = w_early_strb.pop_front();
      bit              [NSUB-1:0] p = w_early_pois.pop_front();
      bit                         l = w_early_last.pop_front();
      longint unsigned            ba = (t.addr & ~longint'(WBY - 1)) + w_beats * WBY;
      if (w_beats == 0)
        for (int j = 0; j < WBY; j++)
        if (s[j] && j < int'(t.addr % WBY))
          err($sformatf("WSTRB lane %0d below start address %010h", j, t.addr));
      for (int j = 0; j < WBY; j++) begin
        if (s[j]) begin
          t.bytes[ba+j] = d[8*j+:8];
          t.pois[ba+j]  = p[j/8];
        end
      end
      if (l != (w_beats == t.len))
        err($sformatf(
            "WLAST=%0d on beat %0d of a %0d-beat burst at %010h", l, w_beats, t.len + 1, t.addr));
      w_beats++;
      if (l || w_beats > t.len) begin
        t.t_wlast = cyc;
        void'(aw_pend.pop_front());
        b_pend[t.id].push_back(t);
        wr_log.push_back(t);
        w_beats = 0;
      end
    end
  endfunction

  function int outstanding();
    return rd_out + wr_out;
  endfunction
endclass
