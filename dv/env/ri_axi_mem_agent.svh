// ri_axi_mem_agent: AXI4 subordinate memory model for the DUT's manager port. Sparse
// byte-addressed storage (ri_sparse_mem); read bursts answered after a programmable
// latency, in order within an ID and in random order across IDs (optionally with beats
// of different IDs interleaved); write bursts applied by strobe when their last beat
// arrives, B answered after a latency, again reordered across IDs; random ready
// backpressure on AR/AW/W and valid gaps on R/B; SLVERR/DECERR and RPOISON by address
// range, and the burst rules of ri_err_map: an error response or RPOISON lanes on a
// chosen beat or B, and read data (a burst or one beat) or a B withheld for a number of
// cycles or until the map is released. One step() per core clock edge: it samples the
// handshakes of the cycle that just ended and drives the next cycle's outputs with
// non-blocking updates.
// Protocol checks live in ri_axi_monitor, not here.
class ri_axi_mem_agent;
  typedef virtual ri_axi_if #(.WB(WB)) vif_t;

  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
    int              beat;
    longint          t_ready;
    int              rule;     // ri_err_map burst rule applied, -1 none
    int              fire;     // index of its entry in errs.fires
    longint          t_beat;   // release cycle of a held beat, -1 not yet reached
  } rd_s;

  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
    int              rule;
    int              fire;
  } aw_s;

  typedef struct {
    bit [WB-1:0]     data;
    bit [WBY-1:0]    strb;
    bit [NSUB-1:0]   pois;
    bit              last;
  } w_s;

  typedef struct {
    int              id;
    bit [1:0]        resp;
    longint          t_ready;
    int              rule;
    int              fire;
  } b_s;

  vif_t          vif;
  ri_axi_cfg     cfg;
  ri_sparse_mem  mem;
  ri_err_map     errs;
  rd_s           rq[16][$];
  aw_s           awq[$];
  w_s            wq[$];
  b_s            bq[16][$];
  bit            r_busy;
  int            r_id;
  int            r_lock;   // ID whose burst is in progress when interleaving is off
  bit            b_busy;
  int            b_id;
  longint        cyc;
  int            n_rd;
  int            n_wr;
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;

  function new(vif_t v, ri_axi_cfg c, ri_sparse_mem m, ri_err_map e);
    vif = v;
    cfg = c;
    mem = m;
    errs = e;
    r_lock = -1;
  endfunction

  task run();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  function void clear();
    foreach (rq[i]) rq[i].delete();
    foreach (bq[i]) bq[i].delete();
    awq.delete();
    wq.delete();
    r_busy = 0;
    b_busy = 0;
    r_lock = -1;
  endfunction

  function bit pct(int p);
    return $urandom_range(99) < p;
  endfunction

  function void step();
    cyc++;
    if (vif.rst_n !== 1'b1) begin
      clear();
      vif.arready <= 1'b0;
      vif.awready <= 1'b0;
      vif.wready <= 1'b0;
      vif.rvalid <= 1'b0;
      vif.bvalid <= 1'b0;
      return;
    end
    // ---- handshakes of the cycle that ended at this edge
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      rd_s r;
      r.id = int'(vif.arid);
      r.addr = vif.araddr;
      r.len = int'(vif.arlen);
      r.beat = 0;
      r.t_ready = cyc + $urandom_range(cfg.rd_lat_max, cfg.rd_lat_min);
      r.rule = errs.match(0, r.id, r.addr, r.len, cyc);
      r.fire = errs.fires.size() - 1;
      r.t_beat = -1;
      if (r.rule >= 0 && !errs.rules[r.rule].hold_beat && errs.rules[r.rule].hold != 0)
        r.t_ready = (errs.rules[r.rule].hold < 0) ? NEVER : r.t_ready + errs.rules[r.rule].hold;
      rq[r.id].push_back(r);
      n_rd++;
    end
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      int ru = errs.match(1, int'(vif.awid), vif.awaddr, int'(vif.awlen), cyc);
      awq.push_back('{id: int'(vif.awid), addr: vif.awaddr, len: int'(vif.awlen), rule: ru,
                      fire: errs.fires.size() - 1});
    end
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1)
      wq.push_back('{data: vif.wdata, strb: vif.wstrb, pois: vif.wpoison, last: vif.wlast});
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
      if (errs.beat_sel(rq[r_id][0].rule, rq[r_id][0].beat, rq[r_id][0].len) &&
          errs.fires[rq[r_id][0].fire].t_resp < 0)
        errs.fires[rq[r_id][0].fire].t_resp = cyc;
      rq[r_id][0].beat++;
      rq[r_id][0].t_beat = -1;
      if (rq[r_id][0].beat > rq[r_id][0].len) begin
        void'(rq[r_id].pop_front());
        r_lock = -1;
      end else r_lock = r_id;
      r_busy = 0;
    end
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      if (bq[b_id][0].rule >= 0) errs.fires[bq[b_id][0].fire].t_resp = cyc;
      void'(bq[b_id].pop_front());
      b_busy = 0;
    end
    commit_writes();
    // ---- next cycle
    vif.arready <= !pct(cfg.ar_bp_pct);
    vif.awready <= !pct(cfg.aw_bp_pct);
    vif.wready <= !pct(cfg.w_bp_pct);
    drive_r();
    drive_b();
  endfunction

  // Applies every write burst whose address and last data beat have both arrived.
  function void commit_writes();
    while (awq.size() != 0) begin
      int nlast = -1;
      aw_s aw;
      bit [1:0] resp;
      longint unsigned base;
      foreach (wq[i]) if (wq[i].last && nlast < 0) nlast = i;
      if (nlast < 0) return;
      aw = awq.pop_front();
      base = aw.addr & ~longint'(WBY - 1);
      resp = errs.wr_resp(aw.addr, (aw.len + 1) * WBY - int'(aw.addr - base));
      if (aw.rule >= 0 && errs.rules[aw.rule].resp != 0) resp = errs.rules[aw.rule].resp;
      for (int n = 0; n <= nlast; n++) begin
        w_s w = wq.pop_front();
        longint unsigned ba = base + n * WBY;
        if (resp == 2'b00) begin
          for (int j = 0; j < WBY; j++)
            if (w.strb[j]) mem.wr(ba + j, w.data[8*j +: 8], w.pois[j / 8]);
        end
      end
      begin
        longint tr = cyc + $urandom_range(cfg.wr_lat_max, cfg.wr_lat_min);
        if (aw.rule >= 0 && errs.rules[aw.rule].hold != 0)
          tr = (errs.rules[aw.rule].hold < 0) ? NEVER : tr + errs.rules[aw.rule].hold;
        bq[aw.id].push_back('{id: aw.id, resp: resp, t_ready: tr, rule: aw.rule,
                              fire: aw.fire});
      end
      n_wr++;
    end
  endfunction

  function void drive_r();
    int cand[$];
    rd_s r;
    longint unsigned ba;
    bit [WB-1:0] d;
    bit [NSUB-1:0] p;
    bit [1:0] resp;
    if (r_busy) return;  // the offered beat is held until accepted
    if (!cfg.r_interleave && r_lock >= 0) begin
      if (rd_ready(r_lock)) cand.push_back(r_lock);
    end else
      for (int i = 0; i < 16; i++) if (rq[i].size() != 0 && rd_ready(i)) cand.push_back(i);
    if (cand.size() == 0 || pct(cfg.r_gap_pct)) begin
      vif.rvalid <= 1'b0;
      return;
    end
    if (cfg.reorder) r_id = cand[$urandom_range(cand.size() - 1)];
    else begin
      r_id = cand[0];
      foreach (cand[i]) if (rq[cand[i]][0].t_ready < rq[r_id][0].t_ready) r_id = cand[i];
    end
    r = rq[r_id][0];
    ba = (r.addr & ~longint'(WBY - 1)) + r.beat * WBY;
    for (int j = 0; j < WBY; j++) d[8*j +: 8] = mem.rd(ba + j);
    for (int l = 0; l < NSUB; l++) begin
      p[l] = errs.rd_poison(ba + 8 * l);
      for (int j = 0; j < 8; j++) p[l] |= mem.rd_pois(ba + 8 * l + j);
    end
    resp = errs.rd_resp(ba, WBY);
    if (errs.beat_sel(r.rule, r.beat, r.len)) begin
      p |= errs.rules[r.rule].pois[NSUB-1:0];
      if (errs.rules[r.rule].resp != 0) resp = errs.rules[r.rule].resp;
    end
    r_busy = 1;
    vif.rvalid <= 1'b1;
    vif.rid <= 4'(r_id);
    vif.rdata <= d;
    vif.rresp <= resp;
    vif.rlast <= (r.beat == r.len);
    vif.rpoison <= p;
  endfunction

  // Whether the next beat of the head burst of ID i may be sent: the burst is due and, for
  // a beat hold, the held beat's time has come (the hold starts when the beat is next).
  function bit rd_ready(int i);
    int ru = rq[i][0].rule;
    if (rq[i][0].t_ready > cyc && !(errs.released && rq[i][0].t_ready == NEVER)) return 0;
    if (ru >= 0 && errs.rules[ru].hold_beat && errs.rules[ru].hold != 0 &&
        errs.beat_sel(ru, rq[i][0].beat, rq[i][0].len)) begin
      if (rq[i][0].t_beat < 0)
        rq[i][0].t_beat = (errs.rules[ru].hold < 0) ? NEVER : cyc + errs.rules[ru].hold;
      if (rq[i][0].t_beat > cyc && !(errs.released && rq[i][0].t_beat == NEVER)) return 0;
    end
    return 1;
  endfunction

  function void drive_b();
    int cand[$];
    if (b_busy) return;
    for (int i = 0; i < 16; i++)
      if (bq[i].size() != 0 && (bq[i][0].t_ready <= cyc || (errs.released &&
                                                            bq[i][0].t_ready == NEVER)))
        cand.push_back(i);
    if (cand.size() == 0 || pct(cfg.b_gap_pct)) begin
      vif.bvalid <= 1'b0;
      return;
    end
    b_id = cand[$urandom_range(cand.size() - 1)];
    b_busy = 1;
    vif.bvalid <= 1'b1;
    vif.bid <= 4'(b_id);
    vif.bresp <= bq[b_id][0].resp;
  endfunction
endclass
