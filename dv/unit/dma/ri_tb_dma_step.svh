// ri_tb_dma_step: the per-cycle responder, scratchpad model and protocol checks of
// ri_tb_dma. Inputs of the DUT change at the falling edge; handshakes are sampled one
// time unit later (the DUT's ready and valid outputs have settled) and the models update
// at once; the DUT takes the same values at the next rising edge.

function automatic logic [AXI_AW-1:0] beat_addr(input logic [AXI_AW-1:0] a, input int unsigned k);
  return ((a >> SZ) << SZ) + AXI_AW'(k * NBY);
endfunction

task automatic drive_inputs();
  int                   cand   [ $];
  bit                   seen_id[16];
  rburst_t              rb;
  logic    [AXI_AW-1:0] ba;
  arready           = ($urandom_range(0, 99) < p_arready);
  awready           = ($urandom_range(0, 99) < p_awready);
  wready            = (aw_q.size() != 0) && ($urandom_range(0, 99) < p_wready);
  spm_rd_ready      = ($urandom_range(0, 99) < p_spm_rd);
  spm_wr_ready      = ($urandom_range(0, 99) < p_spm_wr);
  // scratchpad read response, fixed latency
  spm_rd_rsp_valid  = 1'b0;
  spm_rd_rsp_data   = '0;
  spm_rd_rsp_poison = '0;
  if (srsp_q.size() != 0 && srsp_q[0].due == cyc) begin
    srsp_t s;
    s                 = srsp_q.pop_front();
    spm_rd_rsp_valid  = 1'b1;
    spm_rd_rsp_data   = s.data;
    spm_rd_rsp_poison = s.poison;
  end
  if (srsp_q.size() != 0 && srsp_q[0].due <= cyc) fail("testbench: scratchpad response order");
  // R: the oldest burst of each ID whose latency has passed is a candidate
  if (!r_hold) begin
    foreach (seen_id[i]) seen_id[i] = 1'b0;
    for (int i = 0; i < rb_q.size(); i++) begin
      if (!seen_id[rb_q[i].id]) begin
        seen_id[rb_q[i].id] = 1'b1;
        if (rb_q[i].ready <= cyc) cand.push_back(i);
      end
    end
    if (cand.size() != 0 && $urandom_range(0, 99) >= p_rgap) begin
      // keep the current ID most of the time, so bursts both interleave and run whole
      r_idx = cand[$urandom_range(0, cand.size()-1)];
      foreach (cand[k])
      if (rb_q[cand[k]].id == last_rid && $urandom_range(0, 3) != 0) r_idx = cand[k];
      r_hold = 1'b1;
    end
  end
  rvalid  = r_hold;
  rid     = '0;
  rdata   = '0;
  rresp   = '0;
  rlast   = 1'b0;
  rpoison = '0;
  if (r_hold) begin
    rb  = rb_q[r_idx];
    ba  = beat_addr(rb.addr, rb.beat);
    rid = rb.id;
    for (int i = 0; i < NBY; i++) rdata[i*8+:8] = ext_rd(ba + AXI_AW'(i));
    for (int s = 0; s < NSUB; s++) rpoison[s] = lane_rpoison(ba + AXI_AW'(s * 8));
    rresp = beat_resp(ba);
    rlast = (rb.beat == rb.len - 1);
  end
  // B: the oldest response of each ID whose latency has passed is a candidate
  if (!b_hold) begin
    cand.delete();
    foreach (seen_id[i]) seen_id[i] = 1'b0;
    for (int i = 0; i < b_q.size(); i++) begin
      if (!seen_id[b_q[i].id]) begin
        seen_id[b_q[i].id] = 1'b1;
        if (b_q[i].ready <= cyc) cand.push_back(i);
      end
    end
    if (cand.size() != 0 && $urandom_range(0, 3) != 0) begin
      b_idx  = cand[$urandom_range(0, cand.size()-1)];
      b_hold = 1'b1;
    end
  end
  bvalid = b_hold;
  bid    = b_hold ? b_q[b_idx].id : '0;
  bresp  = b_hold ? b_q[b_idx].resp : '0;
endtask

task automatic check_ar();
  logic    [AXI_AW+AXI_IDW+AXI_LENW-1:0] pl;
  rburst_t                               b;
  logic    [                 AXI_AW-1:0] last_byte;
  pl = {araddr, arid, arlen};
  if (ar_wait && (!arvalid || pl != ar_prev))
    fail("AR payload changed or valid dropped before ready");
  ar_wait = arvalid && !arready;
  ar_prev = pl;
  if (!(arvalid && arready)) return;
  n_ar++;
  if (arburst != AXI_BURST_INCR) fail($sformatf("AR burst type %b", arburst));
  if (arsize != 3'(SZ)) fail($sformatf("AR size %0d, beat is %0d bytes", arsize, NBY));
  if (arlen > 8'(MAX_BURST - 1)) fail($sformatf("AR length %0d beats", arlen + 1));
  if (arcache != 4'b0011 || arprot != 3'b000) fail("AR cache / prot attributes");
  if (arid != AXI_ID_LOAD0 && arid != AXI_ID_LOAD1)
    fail($sformatf("AR with ID %0d from the DMA load path", arid));
  last_byte = beat_addr(araddr, arlen) + AXI_AW'(NBY - 1);
  if ((araddr >> 12) != (last_byte >> 12))
    fail($sformatf("AR %h + %0d beats crosses 4 KiB", araddr, arlen + 1));
  if (!task_active[0]) fail("AR without an active load task");
  if (abort) n_ar_abort++;
  b.id    = arid;
  b.addr  = araddr;
  b.len   = int'(arlen) + 1;
  b.beat  = 0;
  b.ready = cyc + $urandom_range(lat_min, lat_max);
  if (hash_pm(64'(araddr), salt ^ 32'h99) < p_long_rd) begin
    b.ready += long_lat;
    task_long[0] = 1'b1;
  end
  rb_q.push_back(b);
  rd_out++;
  rd_out_id[arid]++;
  if (rd_out > rd_out_max) rd_out_max = rd_out;
  if (rd_out > CFG.AXI_MAX_RD)
    fail($sformatf("%0d reads outstanding, limit %0d", rd_out, CFG.AXI_MAX_RD));
  if (perf_on && perf_first == 0) perf_first = cyc;
endtask

task automatic check_r();
  if (!(rvalid && rready)) return;
  n_rbeats++;
  if (perf_on) begin
    if (perf_busy == 0) perf_first_r = cyc;
    perf_busy++;
    perf_last = cyc;
    r_hs_cyc.push_back(cyc);
  end
  last_r_cyc = cyc;
  par_on_r(beat_addr(rb_q[r_idx].addr, rb_q[r_idx].beat));
  if (n_rbeats > 1 && rid != last_rid) interleaves++;
  if (r_idx != 0) reorders++;
  last_rid = rid;
  rb_q[r_idx].beat++;
  if (rb_q[r_idx].beat == rb_q[r_idx].len) begin
    rd_out--;
    rd_out_id[rb_q[r_idx].id]--;
    rb_q.delete(r_idx);
  end
  r_hold = 1'b0;
endtask

task automatic check_aw();
  logic    [AXI_AW+AXI_IDW+AXI_LENW-1:0] pl;
  wburst_t                               w;
  logic    [                 AXI_AW-1:0] last_byte;
  pl = {awaddr, awid, awlen};
  if (aw_wait && (!awvalid || pl != aw_prev))
    fail("AW payload changed or valid dropped before ready");
  aw_wait = awvalid && !awready;
  aw_prev = pl;
  if (!(awvalid && awready)) return;
  n_aw++;
  par_on_aw();
  if (awburst != AXI_BURST_INCR) fail($sformatf("AW burst type %b", awburst));
  if (awsize != 3'(SZ)) fail($sformatf("AW size %0d", awsize));
  if (awlen > 8'(MAX_BURST - 1)) fail($sformatf("AW length %0d beats", awlen + 1));
  if (awcache != 4'b0011 || awprot != 3'b000) fail("AW cache / prot attributes");
  if (awid == AXI_ID_CPL) begin
    // a completion record write of the bench's client (parity_fatal only)
    if (!cli_on) fail("AW of the completion ID without a client request");
    cli_aw_on_bus(awaddr, awlen);
  end else if (awid != AXI_ID_STORE) begin
    fail($sformatf("AW with ID %0d", awid));
  end
  last_byte = beat_addr(awaddr, awlen) + AXI_AW'(NBY - 1);
  if ((awaddr >> 12) != (last_byte >> 12))
    fail($sformatf("AW %h + %0d beats crosses 4 KiB", awaddr, awlen + 1));
  if (awid == AXI_ID_STORE && !task_active[1]) fail("AW without an active store task");
  if (abort) n_aw_abort++;
  w.id   = awid;
  w.addr = awaddr;
  w.len  = int'(awlen) + 1;
  w.beat = 0;
  aw_q.push_back(w);
  wr_out++;
  if (wr_out > wr_out_max) wr_out_max = wr_out;
  if (wr_out > CFG.AXI_MAX_WR)
    fail($sformatf("%0d writes outstanding, limit %0d", wr_out, CFG.AXI_MAX_WR));
endtask

task automatic check_w();
  logic   [WB+NBY+NSUB:0] pl;
  logic   [   AXI_AW-1:0] ba;
  logic   [   AXI_AW-1:0] a;
  bit                     exp_p;
  bit                     any;
  bresp_t                 b;
  pl = {wdata, wstrb, wpoison, wlast};
  if (w_wait && (!wvalid || pl != w_prev)) fail("W payload changed or valid dropped before ready");
  w_wait = wvalid && !wready;
  w_prev = pl;
  if (!(wvalid && wready)) return;
  n_wbeats++;
  par_on_w();
  if (perf_on) w_hs_cyc.push_back(cyc);
  if (rvalid && rready) n_rw_cyc++;
  if (aw_q.size() == 0) begin
    fail("W beat without an accepted AW");
    return;
  end
  ba = beat_addr(aw_q[0].addr, aw_q[0].beat);
  if (wlast !== (aw_q[0].beat == aw_q[0].len - 1))
    fail($sformatf("WLAST %b on beat %0d of %0d", wlast, aw_q[0].beat + 1, aw_q[0].len));
  if (aw_q[0].id == AXI_ID_CPL) begin
    // a completion record beat: as the client pushed it, never poisoned
    cli_w_on_bus();
    aw_q[0].beat++;
    if (aw_q[0].beat == aw_q[0].len) begin
      b.id    = AXI_ID_CPL;
      b.resp  = AXI_RESP_OKAY;
      b.ready = cyc + $urandom_range(1, b_lat_max);
      b_q.push_back(b);
      void'(aw_q.pop_front());
    end
    return;
  end
  for (int i = 0; i < NBY; i++) begin
    if (aw_q[0].beat == 0 && AXI_AW'(i) < (aw_q[0].addr & AXI_AW'(NBY - 1)) && wstrb[i])
      fail("WSTRB set below the start address of the burst");
  end
  for (int s = 0; s < NSUB; s++) begin
    exp_p = 1'b0;
    any   = 1'b0;
    for (int y = 0; y < 8; y++) begin
      a = ba + AXI_AW'(s * 8 + y);
      if (wstrb[s*8+y]) begin
        any = 1'b1;
        if (!map_e2s.exists(a)) begin
          fail($sformatf("store wrote external byte %h outside its destination", a));
        end else begin
          if (wdata[(s*8+y)*8+:8] !== spm_rd(int'(map_e2s[a])))
            fail($sformatf(
                 "store byte %h: %h expected %h (scratchpad %h)",
                 a,
                 wdata[(s*8+y)*8+:8],
                 spm_rd(
                     int'(map_e2s[a])
                 ),
                 map_e2s[a]
                 ));
          exp_p |= spm_lane_pois(int'(map_e2s[a]));
          ext_mem[a]     = wdata[(s*8+y)*8+:8];
          dst_seen_st[a] = 1'b1;
        end
      end
    end
    // a W-buffer lane injection poisons lane 0 of the first W beat after it
    if (s == 0 && par_w_lane0) exp_p = 1'b1;
    if (any) begin
      if (wpoison[s] !== exp_p)
        fail($sformatf("WPOISON lane %h: %b expected %b", ba + AXI_AW'(s * 8), wpoison[s], exp_p));
      if (wpoison[s]) begin
        n_pois_lane_wr[1]++;
        if (task_active[0]) n_st_pois_in_load++;
      end
    end
  end
  aw_q[0].beat++;
  if (aw_q[0].beat == aw_q[0].len) begin
    b.id   = aw_q[0].id;
    b.resp = AXI_RESP_OKAY;
    if (hash_pm(64'(aw_q[0].addr), salt ^ 32'h77) < p_berr) b.resp = AXI_RESP_SLVERR;
    b.ready = cyc + $urandom_range(1, b_lat_max);
    if (hash_pm(64'(aw_q[0].addr), salt ^ 32'h98) < p_long_wr) begin
      b.ready += long_lat;
      task_long[1] = 1'b1;
    end
    b_q.push_back(b);
    if (b.resp != AXI_RESP_OKAY) task_b_err = 1'b1;
    void'(aw_q.pop_front());
  end
endtask

task automatic check_b();
  if (!(bvalid && bready)) return;
  n_b++;
  last_b_cyc = cyc;
  wr_out--;
  b_q.delete(b_idx);
  b_hold = 1'b0;
endtask

task automatic check_spm();
  logic        [WA+WB+NBY+NSUB-1:0] pl;
  srsp_t                            s;
  int unsigned                      a;
  bit                               exp_p;
  bit                               any;
  // read port
  if (sr_wait && (!spm_rd_valid || spm_rd_addr != sr_prev))
    fail("scratchpad read request changed before acceptance");
  sr_wait = spm_rd_valid && !spm_rd_ready;
  sr_prev = spm_rd_addr;
  if (spm_rd_valid && spm_rd_ready) begin
    if (!task_active[1]) fail("scratchpad read without an active store");
    s.due = cyc + SPM_RD_LAT;
    for (int i = 0; i < NBY; i++) s.data[i*8+:8] = spm_rd(int'(spm_rd_addr) * NBY + i);
    for (int k = 0; k < NSUB; k++) s.poison[k] = spm_lane_pois(int'(spm_rd_addr) * NBY + k * 8);
    srsp_q.push_back(s);
    // after the response is formed: the injection is in the DUT, not in the scratchpad
    par_on_spm_rd(int'(spm_rd_addr) * NBY);
  end
  // write port
  pl = {spm_wr_addr, spm_wr_data, spm_wr_strb, spm_wr_poison};
  if (sw_wait && (!spm_wr_valid || pl != sw_prev))
    fail("scratchpad write request changed before acceptance");
  sw_wait = spm_wr_valid && !spm_wr_ready;
  sw_prev = pl;
  if (spm_wr_valid && spm_wr_ready) begin
    n_spm_wr++;
    par_on_spm_wr();
    for (int k = 0; k < NSUB; k++) begin
      exp_p = 1'b0;
      any   = 1'b0;
      for (int y = 0; y < 8; y++) begin
        a = int'(spm_wr_addr) * NBY + k * 8 + y;
        if (spm_wr_strb[k*8+y]) begin
          any = 1'b1;
          if (!map_s2e.exists(a)) begin
            fail($sformatf("load wrote scratchpad byte %h outside its destination", a));
          end else begin
            if (spm_wr_data[(k*8+y)*8+:8] !== ext_rd(map_s2e[a]))
              fail($sformatf(
                   "load byte %h: %h expected %h (external %h)",
                   a,
                   spm_wr_data[(k*8+y)*8+:8],
                   ext_rd(
                       map_s2e[a]
                   ),
                   map_s2e[a]
                   ));
            exp_p |= ext_src_pois(map_s2e[a]);
            spm_mem[a]     = spm_wr_data[(k*8+y)*8+:8];
            dst_seen_ld[a] = 1'b1;
          end
        end
      end
      if (any) begin
        a = int'(spm_wr_addr) * NBY + k * 8;
        if (spm_wr_poison[k] !== exp_p)
          fail($sformatf("scratchpad poison of lane %h: %b expected %b", a, spm_wr_poison[k], exp_p
               ));
        // scratchpad semantics: a full sub-word takes the new poison, a partial one ORs it
        if (spm_wr_strb[k*8+:8] == 8'hFF) spm_pois[a>>3] = spm_wr_poison[k];
        else spm_pois[a>>3] = spm_lane_pois(a) | spm_wr_poison[k];
        if (spm_wr_poison[k]) begin
          n_pois_lane_wr[0]++;
          if (task_active[1]) n_ld_pois_in_store++;
        end
      end
    end
  end
endtask

task automatic check_misc();
  if (err.valid === 1'b1 && err.cls inside {ERR_FIFO_DATA, ERR_FIFO_CTRL, ERR_CTRL_PAR}) begin
    par_report();
  end else if (err.valid === 1'b1) begin
    if (!(err.cls inside {ERR_RD_BUS, ERR_RPOISON, ERR_WR_BUS, ERR_TIMEOUT}))
      fail($sformatf("o_err class %0d", err.cls));
    if (!(err.src inside {SRC_DMA, SRC_AXI})) fail($sformatf("o_err source %0d", err.src));
    if (!allow_err) fail($sformatf("o_err class %0d on clean traffic", err.cls));
    // read data errors belong to the load path, write response errors to the store path
    if (err.cls == ERR_TIMEOUT) begin
      // info = {write, AXI ID, 0000}; only the load and store IDs carry traffic here
      if (csr.wdog_rd_limit == 0 && csr.wdog_wr_limit == 0) fail("TIMEOUT, watchdogs off");
      if (err.info[7:4] == AXI_ID_STORE && err.info[8]) begin
        n_err_evt[1]++;
        n_to_evt[1]++;
        if (task_active[0]) n_to_in_other[1]++;
      end else if ((err.info[7:4] == AXI_ID_LOAD0 || err.info[7:4] == AXI_ID_LOAD1)
                   && !err.info[8]) begin
        n_err_evt[0]++;
        n_to_evt[0]++;
        if (task_active[1]) n_to_in_other[0]++;
      end else begin
        fail($sformatf("TIMEOUT report info %h", err.info));
      end
    end else if (err.cls == ERR_WR_BUS) begin
      n_err_evt[1]++;
      if (task_active[0]) n_wr_err_in_load++;
    end else begin
      n_err_evt[0]++;
      if (task_active[1]) n_rd_err_in_store++;
    end
  end
  if (hung !== 1'b0 && !allow_hung) fail("o_hung");
  if (inj_done === 1'b1) par_inj_done();
  if (fetch_r_valid === 1'b1) fail("fetch read data without a fetch AR on the bus");
  if (cpl_b_valid === 1'b1) cli_b();
  if (task_active[0] && task_active[1]) n_both_cyc++;
  if (ld_done === 1'b1 && st_done === 1'b1) n_same_done++;
  if (ld_done === 1'b1) port_done(0);
  if (st_done === 1'b1) port_done(1);
  // o_idle only with no task on either port (a done pulse clears its task above)
  if (idle === 1'b1 && task_active[0]) fail("o_idle with a load task active");
  if (idle === 1'b1 && task_active[1]) fail("o_idle with a store task active");
endtask

task automatic port_done(input int p);
  n_done++;
  done_cyc[p] = cyc;
  if (!task_active[p]) begin
    fail($sformatf("%s done pulse without an active task", port_name(p)));
  end else begin
    check_task_done(p);
  end
  task_active[p] = 1'b0;
endtask

initial begin
  wait (rst_n === 1'b1);
  forever begin
    @(negedge clk);
    drive_inputs();
    #1;
    check_ar();
    check_r();
    check_aw();
    check_w();
    check_b();
    check_spm();
    check_misc();
    @(posedge clk);
    cyc++;
  end
end
