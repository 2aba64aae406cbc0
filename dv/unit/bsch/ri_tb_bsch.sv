// ri_tb_bsch: unit testbench of the bitmap scheduler (ri_bsch_top), written from the
// bitmap scheduler chapter, the dataflow chapter and the data formats chapter. A per-cycle
// harness plays the weight stream decoder (prefix-valid bundles of up to WSD_TPC tiles
// held until o_tile_ready, random gaps) and the activation window (ri_tb_bsch_win). Every
// tile is also pushed into the grouping model (ri_tb_bsch_model) when it is generated, so
// the expected groups depend on the stream alone. Checks, every cycle:
//   t0 (o_sel_valid): the next expected group, in order: side information, window column
//     of every valid slot, o_nz_slots; i_win_full of its buffer set; no group of a buffer
//     after its job_last group until the window has dropped i_win_full for it;
//   t0 + AWIN_SEL_LAT: o_mac_valid, prefix slot valid bits, weights, each slot's poison
//     (that of its own value), dtype;
//   t0 + AWIN_SEL_LAT + MAC_LAT: o_acc_valid, o_acc_grp, slot valid bits, row tags;
//   no valid output, slot valid bit or o_nz_slots outside those cycles; no o_err unless
//   the test expects reports (they are then logged for the test to check);
//   o_idle low while accepted tiles have groups not issued, high once drained.
// A flush or reset (mid-traffic) drops the stream, the expected groups and every output
// due after that cycle, including a bundle shown in that cycle; the scheduler must
// restart clean. Tests (+TEST=): random, dense, single, absent, winfull, sweep, flush,
// reset, perf; BF16: bf16, bf16_rows, bf16_dense, bf16_flush, which also check the FP32
// spacing at every issue (check_spacing); tqpar: tile queue parity injection (one task
// per file, included below). INT4 (int4_*): a record driver plays the decoder's scale
// channel (records in tile order, offered no later than the bundle holding their tile,
// or late on purpose), and the INT4 spacing is checked at every issue (check_spacing4).
// wpois: tiles with clean and poisoned values on every packing path (weight poison per
// value). FP8 (fp8*): FP8 grouping, slot placement and Sensor-hub halves against the
// model, FP32 spacing at every issue, segments of a job possibly interleaved (pick_group).
// +SEED=n seeds the generators; +TRACE prints the issue cycle and number of every group.
// The last line is RESULT: PASS or RESULT: FAIL <reason>.
module ri_tb_bsch;
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_tb_bsch_pkg::*;

  localparam int unsigned MAC_DLY     = AWIN_SEL_LAT;            // t0 to o_mac_*
  localparam int unsigned ACC_DLY     = AWIN_SEL_LAT + MAC_LAT;  // t0 to o_acc_*
  localparam int unsigned STALL_LIMIT = 5000;   // cycles without progress while work waits
  localparam int unsigned SQ_AHEAD    = 4 * TPC + 16;  // tiles generated ahead of the port

  // ---------------------------------------------------------------- DUT
  logic                      clk;
  logic                      rst_n;
  layer_t                    layer;
  logic    [TPC-1:0]         tile_valid;
  tile_t   [TPC-1:0]         tile;
  logic                      tile_ready;
  logic    [    1:0]         win_full;
  logic                      sel_valid;
  grp_t                      sel_grp;
  logic    [  S-1:0][KW-1:0] sel_kcol;
  logic                      mac_valid;
  logic                      mac_dtype;
  logic    [  S-1:0]         mac_slot_valid;
  logic    [  S-1:0][  15:0] mac_wt;
  logic    [  S-1:0]         mac_wpoison;
  logic                      acc_valid;
  grp_t                      acc_grp;
  logic    [  S-1:0]         acc_slot_valid;
  logic    [  S-1:0][   1:0] acc_row;
  logic    [    7:0]         nz_slots;
  logic                      flush;
  logic                      idle;
  err_evt_t                  err;
  csr_t                      csr;             // injection disarmed: no parity flip
  logic                      inj_done;
  logic                      wsc_valid;
  wsc_t                      wsc;
  logic                      wsc_ready;

  ri_bsch_top #(
      .CFG(CFG)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_layer         (layer),
      .i_tile_valid    (tile_valid),
      .i_tile          (tile),
      .o_tile_ready    (tile_ready),
      .i_wsc_valid     (wsc_valid),
      .i_wsc           (wsc),
      .o_wsc_ready     (wsc_ready),
      .i_win_full      (win_full),
      .i_acc_hold      (1'b0),
      .o_sel_valid     (sel_valid),
      .o_sel_grp       (sel_grp),
      .o_sel_kcol      (sel_kcol),
      .o_mac_valid     (mac_valid),
      .o_mac_dtype     (mac_dtype),
      .o_mac_slot_valid(mac_slot_valid),
      .o_mac_wt        (mac_wt),
      .o_mac_wpoison   (mac_wpoison),
      .o_acc_valid     (acc_valid),
      .o_acc_grp       (acc_grp),
      .o_acc_slot_valid(acc_slot_valid),
      .o_acc_row       (acc_row),
      .o_nz_slots      (nz_slots),
      .i_flush         (flush),
      .o_idle          (idle),
      .o_err           (err),
      .i_csr           (csr),
      .o_inj_done      (inj_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------- harness state
  int unsigned     cyc;
  int unsigned     errors;
  string           first_error;
  int unsigned     watchdog;        // cycle limit of the test
  bit              checking;        // outputs checked (from the first reset edge on)
  ri_tb_bsch_model model;
  ri_tb_bsch_gen   gen;
  ri_tb_bsch_win   win;
  ri_tb_bsch_grp   fmt;             // formats side information in messages
  tile_t           sq[$];           // tiles not yet accepted, in stream order
  int unsigned     sq_gid[$];       // group holding each tile's last non-zero
  ri_tb_bsch_grp   exp_q[$];        // groups not yet issued, in order
  int unsigned     mac_due[$];
  ri_tb_bsch_grp   mac_g[$];
  int unsigned     acc_due[$];
  ri_tb_bsch_grp   acc_g[$];
  int unsigned     bundle_n;        // tiles offered (held until accepted)
  int unsigned     jobs_left;       // jobs still to generate
  bit              barrier[2];      // job_last group of the buffer issued, no drop seen yet
  int              max_pend_id;     // highest group holding a non-zero of an accepted tile
  bit              pend_h1;
  bit              pend_h2;
  int unsigned     last_progress;

  // driver knobs
  int unsigned     gap_pct;         // percent of cycles without a bundle
  int unsigned     long_gap_pm;     // per mille of cycles that start a long gap
  int unsigned     long_gap_max;
  int unsigned     gap_left;
  bit              max_bundle;      // always offer WSD_TPC tiles when available

  // requests of the tests, applied at the next cycle
  bit              flush_req;
  int unsigned     rst_req;         // reset cycles still to apply

  // statistics
  int unsigned     n_issued;
  int unsigned     n_slots;
  int unsigned     n_markers;
  int unsigned     n_mac;
  int unsigned     n_acc;
  int unsigned     n_acc_tiles;
  int unsigned     n_offer_wait;    // cycles with a bundle offered and not taken
  int unsigned     n_barrier_hold;  // cycles a job_last barrier was pending
  int unsigned     n_barrier_block; // of those: i_win_full still set, next group of that buffer
                                    // has its tiles in the scheduler (a late release)
  int unsigned     n_flush;
  int unsigned     n_reset;
  int unsigned     n_dropped;       // expected groups dropped by flush or reset
  int unsigned     last_fire_cyc;
  int unsigned     issue_cyc[int unsigned];
  bit              allow_err;       // o_err reports expected: logged, not failed
  err_evt_t        err_log[$];
  int unsigned     n_inj_done;
  bit              trace;
  // scale-record report corner (t_int4_scbhold); read from the design as evidence only
  bit              flush_bad_take;  // flush in the cycle after the next failing record take
  int unsigned     n_scb_hold;      // failing record at the head while a record report waits
                                    // held by a group-queue or tile-queue report or a flush
  int unsigned     n_scb_flush;     // flush cycles with a record report waiting

  // INT4 scale-record driver: records of the tiles not yet taken (or taken, when late),
  // in tile order, each with the sequence number of its tile, its closing group and the
  // way it is offered: once its tile is fewer than lead tiles from the front of the port
  // queue, at the latest with the bundle holding it (the channel busy with an earlier
  // record can delay it); late: only rq_late cycles after its tile was taken (the record
  // "somehow absent" when the group closes)
  wsc_t            rq[$];
  int unsigned     rq_seq[$];
  int unsigned     rq_gid[$];
  int unsigned     rq_lead[$];
  int              rq_late[$];      // -1: not late; otherwise the delay in cycles
  int unsigned     rq_ready_at;     // late head: cycle from which it may be offered
  bit              rq_armed;        // rq_ready_at set for the late head
  bit              rec_held;        // the head record is offered, not yet taken
  int unsigned     tile_seq;        // sequence number of the next tile added
  int unsigned     sq_seq[$];
  int unsigned     rec_lead_max;    // knob: records offered up to this many tiles early
  int unsigned     rec_late_pct;    // knob: percent of late records
  int unsigned     rec_late_max;    // knob: their delay after the tile, cycles
  int unsigned     rec_take_cyc[int unsigned];  // closing group id -> cycle its record was taken
  bit              rec_late_of[int unsigned];   // closing group id -> its record was late
  bit              rec_par_of[int unsigned];    // closing group id -> its record fails its
                                                // parity (it may wait for a record report)
  int unsigned     n_rec_taken;
  int unsigned     n_rec_late;      // late records taken
  int unsigned     n_rec_hold;      // gend groups issued after a late record (held)
  int unsigned     n_wsc_wait;      // cycles a record was offered and not taken

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors < 30) $display("ERROR @cycle %0d: %s", cyc, msg);
  endtask

  function automatic tile_t rand_tile();
    logic [$bits(tile_t)-1:0] v;
    v = '0;
    for (int i = 0; i < $bits(tile_t); i += 32) v = (v << 32) | $bits(tile_t)'($urandom());
    return tile_t'(v);
  endfunction

  function automatic layer_t rand_layer();
    logic [$bits(layer_t)-1:0] v;
    v = '0;
    for (int i = 0; i < $bits(layer_t); i += 32) v = (v << 32) | $bits(layer_t)'($urandom());
    return layer_t'(v);
  endfunction

  // move the model's closed groups to the expected queue
  task automatic take_groups();
    while (model.out.size() != 0) exp_q.push_back(model.out.pop_front());
    if (model.err != "") begin
      fail({"stream generator: ", model.err});
      model.err = "";
    end
  endtask

  // a directed tile: pushed to the port queue and the model
  task automatic add_tile(input tile_t t);
    int unsigned gid;
    bit          rec;
    rec = t.seg_last && t.gend && model.int4;
    if (rec) begin
      if (gen.rec_out.size() == 0) fail("stream generator: gend tile without a scale record");
      else model.rec = gen.rec_out.pop_front();
    end
    sq.push_back(t);
    sq_seq.push_back(tile_seq);
    gid = model.push(t);
    sq_gid.push_back(gid);
    if (rec) add_rec(model.rec, gid);
    tile_seq++;
    take_groups();
  endtask

  // the record of tile tile_seq, closing group gid
  task automatic add_rec(input wsc_t r, input int unsigned gid);
    rq.push_back(r);
    rq_seq.push_back(tile_seq);
    rq_gid.push_back(gid);
    rq_lead.push_back($urandom_range(0, rec_lead_max));
    if (rec_late_pct != 0 && $urandom_range(0, 99) < rec_late_pct)
      rq_late.push_back($urandom_range(0, rec_late_max));
    else rq_late.push_back(-1);
  endtask

  // scale channel of this cycle (after the bundle is chosen): the head record is offered
  // when its rule allows, and then held until taken
  task automatic drive_wsc(input bit drop);
    int unsigned front;
    bit          offer;
    wsc_valid = 1'b0;
    wsc = '0;
    if (model.int4) wsc = wsc_t'({$urandom(), $urandom(), $urandom()});
    if (drop || rq.size() == 0) return;
    front = (sq_seq.size() != 0) ? sq_seq[0] : tile_seq;
    offer = rec_held;
    if (!offer && rq_late[0] >= 0) begin
      // late: wait until its tile was taken, then the delay
      if (!rq_armed && rq_seq[0] < front) begin
        rq_armed = 1'b1;
        rq_ready_at = cyc + rq_late[0];
      end
      offer = rq_armed && cyc >= rq_ready_at;
    end else if (!offer) begin
      // early or with its bundle, never after it
      offer = (rq_seq[0] < front) || (rq_seq[0] - front < rq_lead[0]) ||
              (bundle_n != 0 && rq_seq[0] - front < bundle_n);
    end
    if (offer) begin
      wsc_valid = 1'b1;
      wsc = rq[0];
      rec_held = 1'b1;
    end
  endtask

  // a record offered this cycle and taken
  task automatic take_wsc();
    int unsigned gid;
    if (!(wsc_valid === 1'b1 && wsc_ready === 1'b1)) begin
      if (wsc_valid === 1'b1) n_wsc_wait++;
      return;
    end
    gid = rq_gid.pop_front();
    rec_take_cyc[gid] = cyc;
    rec_late_of[gid] = (rq_late[0] >= 0);
    if (rq_late[0] >= 0) n_rec_late++;
    void'(rq.pop_front());
    void'(rq_seq.pop_front());
    void'(rq_lead.pop_front());
    void'(rq_late.pop_front());
    rq_armed = 1'b0;
    rec_held = 1'b0;
    n_rec_taken++;
  endtask

  task automatic refill_stream();
    while (jobs_left != 0 && sq.size() < SQ_AHEAD) begin
      if (!gen.next_job()) begin
        jobs_left = 0;
        break;
      end
      jobs_left--;
      while (gen.out.size() != 0) add_tile(gen.out.pop_front());
    end
  endtask

  // flush or reset in this cycle: nothing queued survives, nothing due later may appear
  task automatic abandon();
    n_dropped += exp_q.size();
    sq.delete();
    sq_gid.delete();
    sq_seq.delete();
    rq.delete();
    rq_seq.delete();
    rq_gid.delete();
    rq_lead.delete();
    rq_late.delete();
    rq_armed = 1'b0;
    rec_held = 1'b0;
    gen.rec_out.delete();
    exp_q.delete();
    model.clear();
    while (mac_due.size() != 0 && mac_due[mac_due.size()-1] > cyc) begin
      void'(mac_due.pop_back());
      void'(mac_g.pop_back());
    end
    while (acc_due.size() != 0 && acc_due[acc_due.size()-1] > cyc) begin
      void'(acc_due.pop_back());
      void'(acc_g.pop_back());
    end
    win.clear(cyc);
    barrier[0] = 1'b0;
    barrier[1] = 1'b0;
    max_pend_id = -1;
    bundle_n = 0;
    gap_left = 0;
    sp_prev = null;
    g4_prev = null;
    ready_cyc.delete();
  endtask

  // ---------------------------------------------------------------- output checks
  task automatic check_sel(input ri_tb_bsch_grp g);
    int unsigned b;
    b = int'(g.grp.buf_id);
    if (win_full[b] !== 1'b1)
      fail($sformatf("%s issued while i_win_full[%0d] is low", g.str(), b));
    if (barrier[b])
      fail($sformatf("%s issued after the job_last group of buffer %0d, %s", g.str(), b,
                     "before the window dropped i_win_full"));
    if (sel_grp !== g.grp)
      fail($sformatf("o_sel_grp %s, expected %s", g.grp_str(sel_grp), g.str()));
    if (nz_slots !== 8'(g.n))
      fail($sformatf("o_nz_slots %0d, expected %0d for %s", nz_slots, g.n, g.str()));
    for (int s = 0; s < S; s++) begin
      if (g.mask()[s] && sel_kcol[s] !== g.kcol[s])
        fail($sformatf("%s slot %0d: window column %0d, expected %0d", g.str(), s, sel_kcol[s],
                       g.kcol[s]));
    end
  endtask

  task automatic check_mac(input ri_tb_bsch_grp g);
    if (mac_dtype !== g.grp.dtype)
      fail($sformatf("o_mac_dtype %b, expected %b for %s", mac_dtype, g.grp.dtype, g.str()));
    if (mac_slot_valid !== g.mask())
      fail($sformatf("o_mac_slot_valid %h, expected %h for %s", mac_slot_valid, g.mask(), g.str()));
    for (int s = 0; s < S; s++) begin
      // FP8: the byte in [7:0] of the slot's weight (dataflow chapter, Cell mapping)
      if (g.mask()[s] && g.f8 && mac_wt[s][7:0] !== g.wt[s][7:0])
        fail($sformatf("%s slot %0d: FP8 weight %h, expected %h", g.str(), s, mac_wt[s][7:0],
                       g.wt[s][7:0]));
      if (g.mask()[s] && !g.f8 && mac_wt[s] !== g.wt[s])
        fail($sformatf("%s slot %0d: weight %h, expected %h", g.str(), s, mac_wt[s], g.wt[s]));
      if (g.mask()[s] && mac_wpoison[s] !== g.pois[s])
        fail($sformatf("%s slot %0d: weight poison %b, expected %b", g.str(), s, mac_wpoison[s],
                       g.pois[s]));
    end
  endtask

  task automatic check_acc(input ri_tb_bsch_grp g);
    if (acc_grp !== g.grp)
      fail($sformatf("o_acc_grp %s, expected %s", g.grp_str(acc_grp), g.str()));
    if (acc_slot_valid !== g.mask())
      fail($sformatf("o_acc_slot_valid %h, expected %h for %s", acc_slot_valid, g.mask(), g.str()));
    for (int s = 0; s < S; s++) begin
      if (g.mask()[s] && acc_row[s] !== g.row[s])
        fail($sformatf("%s slot %0d: row tag %0d, expected %0d", g.str(), s, acc_row[s],
                       g.row[s]));
      if (g.bf && !g.mask()[s] && acc_row[s] !== 2'd0)
        fail($sformatf("%s slot %0d: row tag %0d outside a valid BF16 slot", g.str(), s,
                       acc_row[s]));
    end
  endtask

  // FP32 spacing (dataflow chapter): no two quad sums of one accumulator (bank, entry, row)
  // in consecutive cycles: Vision-inference, two groups issued back to back with the same
  // bank and entry and a common row; Sensor-hub, two qlast items so. No needless spacing:
  // a group of the same segment as the group before it, without dep, whose tiles were all
  // taken BF_MARGIN or more cycles before that group issued, issues in the next cycle.
  localparam int unsigned BF_MARGIN = 12;
  bit            sp_prev_vld;     // a group (not a marker) issued in the previous cycle
  int unsigned   sp_prev_cyc;
  ri_tb_bsch_grp sp_prev;
  int unsigned   ready_cyc[int unsigned];  // cycle the last tile of a group was taken
  int unsigned   n_dep_seen;      // dep groups issued
  int unsigned   n_dep_wait;      // of those: the predecessor issued 2 cycles before
  int unsigned   n_b2b_check;     // back-to-back issues checked for needless spacing
  int unsigned   n_bubble;        // needless one-or-more-cycle delays

  task automatic check_spacing(input ri_tb_bsch_grp g);
    bit conflict;
    if (!g.bf) begin
      sp_prev_vld = 1'b0;
      return;
    end
    conflict = 1'b0;
    if (sp_prev != null && sp_prev_cyc + 1 == cyc && !g.grp.marker && !sp_prev.grp.marker &&
        sp_prev.grp.bank == g.grp.bank && sp_prev.grp.entry == g.grp.entry &&
        (sp_prev.rows & g.rows) != 0 && (!SENSOR || (g.grp.qlast && sp_prev.grp.qlast)))
      conflict = 1'b1;
    if (conflict)
      fail($sformatf("FP32 spacing: %s issued in the cycle after %s, a common row", g.str(),
                     sp_prev.str()));
    if (g.dep) begin
      n_dep_seen++;
      if (sp_prev != null && sp_prev.id + 1 == g.id && sp_prev_cyc + 2 == cyc) n_dep_wait++;
    end
    // needless spacing: the predecessor in the stream issued, this group was ready well
    // before, same segment, no dep
    if (sp_prev != null && sp_prev.id + 1 == g.id && !g.dep && !g.grp.marker &&
        !sp_prev.grp.marker && sp_prev.seg == g.seg && ready_cyc.exists(g.id) &&
        ready_cyc[g.id] + BF_MARGIN <= sp_prev_cyc && rec_ok(g, sp_prev_cyc)) begin
      n_b2b_check++;
      if (cyc != sp_prev_cyc + 1) begin
        n_bubble++;
        fail($sformatf("%s issued %0d cycles after %s with no FP32 dependence", g.str(),
                       cyc - sp_prev_cyc, sp_prev.str()));
      end
    end
    sp_prev     = g;
    sp_prev_cyc = cyc;
  endtask

  // a gend group's record was taken well before cyc (it cannot hold the group then)
  function automatic bit rec_ok(input ri_tb_bsch_grp g, input int unsigned c);
    if (!g.grp.gend) return 1'b1;
    if (rec_par_of.exists(g.id)) return 1'b0;
    return rec_take_cyc.exists(g.id) && rec_take_cyc[g.id] + BF_MARGIN <= c;
  endfunction

  // INT4 spacing (dataflow chapter, Weight groups (INT4)): no group of a (bank, entry) in
  // the cycle after a gend group of that (bank, entry). No needless bubble: the group
  // after a gend group (not job_last), in the same buffer and without dep, that was in the
  // scheduler's group queue behind it when that group issued (a white-box precondition:
  // the queue count, never an expected value), issues in the next cycle. A gend group
  // issues only after its record was taken.
  ri_tb_bsch_grp g4_prev;
  int unsigned   g4_prev_cyc;
  int unsigned   g4_prev_gq;      // groups in the group queue when it issued (white box)
  int unsigned   gq_cnt_last;     // u_dut's group queue count in the previous cycle
  int unsigned   n_gdep_seen;     // gdep groups issued
  int unsigned   n_gdep_wait;     // of those: two cycles after their gend predecessor
  int unsigned   n_g4_b2b;        // groups after a gend group checked for a needless bubble

  task automatic check_spacing4(input ri_tb_bsch_grp g);
    if (g4_prev != null && g4_prev_cyc + 1 == cyc && g4_prev.grp.gend &&
        g4_prev.grp.bank == g.grp.bank && g4_prev.grp.entry == g.grp.entry)
      fail($sformatf("INT4 spacing: %s issued in the cycle after the gend %s", g.str(),
                     g4_prev.str()));
    if (g.grp.gend) begin
      if (!rec_take_cyc.exists(g.id) || rec_take_cyc[g.id] >= cyc)
        fail($sformatf("%s issued before its scale record was taken", g.str()));
      else if (rec_late_of[g.id]) n_rec_hold++;
    end
    if (g.gdep) begin
      n_gdep_seen++;
      if (g4_prev != null && g4_prev.id + 1 == g.id && g4_prev_cyc + 2 == cyc) n_gdep_wait++;
    end
    if (g.grp.int4 && g4_prev != null && g4_prev.id + 1 == g.id && g4_prev.grp.gend && !g.dep &&
        !g4_prev.grp.job_last && g4_prev.grp.buf_id == g.grp.buf_id && g4_prev_gq >= 2) begin
      n_g4_b2b++;
      if (cyc != g4_prev_cyc + 1)
        fail($sformatf("%s issued %0d cycles after the gend %s with no dependence", g.str(),
                       cyc - g4_prev_cyc, g4_prev.str()));
    end
    g4_prev     = g;
    g4_prev_cyc = cyc;
    g4_prev_gq  = gq_cnt_last;
  endtask

  // The expected group the scheduler issues. FP8 (dataflow chapter, Slot grouping (FP8),
  // FP32 spacing and order): the groups of different segments of one job may be issued
  // interleaved, each segment's groups in their order and the job's last group last; the
  // issued group is the first not-yet-issued group of one of the job's segments whose
  // side information matches o_sel_grp (its entry tells the segments apart). Otherwise,
  // and when none matches, the next group in stream order.
  function automatic ri_tb_bsch_grp pick_group();
    ri_tb_bsch_grp g;
    int unsigned   seen[int unsigned];
    if (!exp_q[0].f8 || exp_q[0].grp === sel_grp) return exp_q.pop_front();
    for (int i = 0; i < exp_q.size(); i++) begin
      if (!exp_q[i].f8 || exp_q[i].grp.job_last) break;
      if (seen.exists(exp_q[i].seg)) continue;
      seen[exp_q[i].seg] = 1;
      if (exp_q[i].grp === sel_grp) begin
        g = exp_q[i];
        exp_q.delete(i);
        n_f8_ilv++;
        return g;
      end
    end
    return exp_q.pop_front();
  endfunction
  int unsigned n_f8_ilv;  // FP8 groups issued ahead of an earlier segment's group

  task automatic monitor();
    ri_tb_bsch_grp g;
    bit            jl;
    int unsigned   jl_buf;
    jl = 1'b0;
    jl_buf = 0;
    // t0: select output to the window
    if (sel_valid === 1'b1) begin
      if (exp_q.size() == 0) begin
        fail($sformatf("group issued (%s), none expected", fmt.grp_str(sel_grp)));
      end else begin
        g = pick_group();
        check_sel(g);
        mac_due.push_back(cyc + MAC_DLY);
        mac_g.push_back(g);
        acc_due.push_back(cyc + ACC_DLY);
        acc_g.push_back(g);
        issue_cyc[g.id] = cyc;
        if (trace) $display("TRACE %0d %0d", cyc, g.id);
        check_spacing4(g);
        check_spacing(g);
        n_issued++;
        n_slots += g.n;
        if (g.n == 0) n_markers++;
        last_progress = cyc;
        if (g.grp.job_last) begin
          jl = 1'b1;
          jl_buf = int'(g.grp.buf_id);
        end
      end
    end else begin
      if (sel_valid !== 1'b0) fail("o_sel_valid unknown");
      if (nz_slots !== 8'd0) fail($sformatf("o_nz_slots %0d without an issue", nz_slots));
    end
    // t0 + AWIN_SEL_LAT: weights to the MAC array
    while (mac_due.size() != 0 && mac_due[0] < cyc) begin
      fail($sformatf("%s: MAC output missing", mac_g[0].str()));
      void'(mac_due.pop_front());
      void'(mac_g.pop_front());
    end
    if (mac_due.size() != 0 && mac_due[0] == cyc) begin
      void'(mac_due.pop_front());
      g = mac_g.pop_front();
      if (mac_valid !== 1'b1) fail($sformatf("%s: o_mac_valid low at t0 + %0d", g.str(), MAC_DLY));
      else begin
        check_mac(g);
        n_mac++;
      end
    end else begin
      if (mac_valid !== 1'b0) fail("o_mac_valid without a group due");
      if (mac_slot_valid !== '0) fail($sformatf("o_mac_slot_valid %h outside a valid cycle",
                                                mac_slot_valid));
    end
    // t0 + AWIN_SEL_LAT + MAC_LAT: row tags and group to the accumulator
    while (acc_due.size() != 0 && acc_due[0] < cyc) begin
      fail($sformatf("%s: accumulator output missing", acc_g[0].str()));
      void'(acc_due.pop_front());
      void'(acc_g.pop_front());
    end
    if (acc_due.size() != 0 && acc_due[0] == cyc) begin
      void'(acc_due.pop_front());
      g = acc_g.pop_front();
      if (acc_valid !== 1'b1) fail($sformatf("%s: o_acc_valid low at t0 + %0d", g.str(), ACC_DLY));
      else begin
        check_acc(g);
        n_acc++;
      end
    end else begin
      if (acc_valid !== 1'b0) fail("o_acc_valid without a group due");
      if (acc_slot_valid !== '0) fail($sformatf("o_acc_slot_valid %h outside a valid cycle",
                                                acc_slot_valid));
    end
    if (err.valid === 1'b1 && allow_err) err_log.push_back(err);
    else if (err.valid !== 1'b0)
      fail($sformatf("o_err class %0d source %0d info %h", err.cls, err.src, err.info));
    if (inj_done === 1'b1) n_inj_done++;
    if (pend_h1 && pend_h2 && idle !== 1'b0) fail("o_idle high while accepted tiles wait");
    // window barrier: a drop seen in this cycle lifts it; a job_last issue arms it
    for (int b = 0; b < 2; b++) begin
      if (win_full[b] == 1'b0) barrier[b] = 1'b0;
      if (barrier[b]) n_barrier_hold++;
      if (barrier[b] && exp_q.size() != 0 && int'(exp_q[0].grp.buf_id) == b &&
          max_pend_id >= int'(exp_q[0].id))
        n_barrier_block++;
    end
    if (jl) begin
      barrier[jl_buf] = 1'b1;
      win.job_last_issued(jl_buf, cyc);
    end
  endtask

  // ---------------------------------------------------------------- one cycle
  task automatic step();
    int unsigned n;
    bit          fire;
    bit          drop;
    bit          pend;
    @(negedge clk);
    if (rst_req != 0) begin
      rst_n = 1'b0;
      rst_req--;
    end else begin
      rst_n = 1'b1;
    end
    flush = flush_req;
    flush_req = 1'b0;
    drop = flush || !rst_n;
    win.tick(cyc);
    win_full = {win.full[1], win.full[0]};
    // weight stream decoder: a held bundle stays; otherwise a new one or a gap
    if (!drop) refill_stream();
    if (bundle_n == 0 && !drop && sq.size() != 0) begin
      if (gap_left != 0) gap_left--;
      else if (!max_bundle && long_gap_pm != 0 && $urandom_range(0, 999) < long_gap_pm)
        gap_left = $urandom_range(10, long_gap_max);
      else if (max_bundle || $urandom_range(0, 99) >= gap_pct) begin
        n = max_bundle ? TPC : $urandom_range(1, TPC);
        bundle_n = (n > sq.size()) ? sq.size() : n;
      end
    end
    for (int i = 0; i < TPC; i++) begin
      if (i < bundle_n && !drop) begin
        tile_valid[i] = 1'b1;
        tile[i]       = sq[i];
      end else begin
        tile_valid[i] = 1'b0;
        tile[i]       = rand_tile();
      end
    end
    // in a reset or flush cycle the decoder may still show a bundle (the held one, or
    // well-formed tiles during a longer reset); whatever is taken there must be dropped
    if (drop && checking && $urandom_range(0, 1) == 0) begin
      n = $urandom_range(1, TPC);
      for (int unsigned i = 0; i < n; i++) begin
        tile_valid[i] = 1'b1;
        tile[i] = (i < sq.size()) ? sq[i] : gen.make_tile(gen.pattern(), $urandom_range(0, KS - 1),
                                                          $urandom_range(0, NE - 1));
      end
    end
    drive_wsc(drop);
    #1;
    if (checking) monitor();
    if (!drop) take_wsc();
    if (checking && rst_n && u_dut.wq_pend === 1'b1 && u_dut.wq_valid === 1'b1 &&
        u_dut.wq_perr === 1'b1 && (u_dut.gq_ctrl_err === 1'b1 || u_dut.gq_data_err === 1'b1 ||
                                   u_dut.tq_pend_r === 1'b1 || flush))
      n_scb_hold++;
    if (checking && flush && u_dut.wq_pend === 1'b1) n_scb_flush++;
    if (flush_bad_take && !drop && u_dut.wq_take === 1'b1 && u_dut.wq_perr === 1'b1) begin
      flush_req = 1'b1;
      flush_bad_take = 1'b0;
    end
    fire = !drop && bundle_n != 0 && tile_ready === 1'b1;
    if (!drop && bundle_n != 0 && tile_ready !== 1'b1) n_offer_wait++;
    if (fire) begin
      for (int unsigned i = 0; i < bundle_n; i++) begin
        void'(sq.pop_front());
        void'(sq_seq.pop_front());
        n = sq_gid.pop_front();
        if (int'(n) > max_pend_id) begin
          // groups below n are complete in the tiles taken (group max_pend_id too, which
          // was the newest when the last tile was taken); group n may still be open
          for (int k = (max_pend_id > int'(n) - 64) ? max_pend_id : int'(n) - 64;
               k < int'(n); k++)
            if (k >= 0) ready_cyc[k] = cyc;
          max_pend_id = int'(n);
        end
        n_acc_tiles++;
      end
      bundle_n = 0;
      last_fire_cyc = cyc;
      last_progress = cyc;
    end
    if (drop) begin
      if (flush) n_flush++;
      abandon();
      last_progress = cyc;
    end
    if (!rst_n) checking = 1'b1;
    gq_cnt_last = int'(u_dut.gq_count);
    pend = (exp_q.size() != 0) && (max_pend_id >= int'(exp_q[0].id));
    pend_h2 = pend_h1;
    pend_h1 = pend;
    if (checking && (exp_q.size() != 0 || sq.size() != 0) &&
        cyc - last_progress > STALL_LIMIT) begin
      fail($sformatf("no tile taken and no group issued for %0d cycles (%0d groups waiting)",
                     STALL_LIMIT, exp_q.size()));
      last_progress = cyc;
    end
    cyc++;
  endtask

  initial begin
    wait (rst_n === 1'b0);
    forever step();
  end

  task automatic run(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit drained();
    return jobs_left == 0 && sq.size() == 0 && bundle_n == 0 && exp_q.size() == 0 &&
           mac_due.size() == 0 && acc_due.size() == 0 && rq.size() == 0;
  endfunction

  // generate n more jobs and wait until every group is issued and out of the delay lines;
  // then o_idle must be high
  task automatic run_jobs(input int unsigned n);
    jobs_left += n;
    while (!drained() && cyc < watchdog) run(1);
    run(8);
    if (checking && drained() && idle !== 1'b1) fail("o_idle low after every group drained");
  endtask

  task automatic do_reset(input int unsigned ncyc);
    rst_req = ncyc;
    n_reset++;
    run(ncyc + 1);
  endtask

  task automatic report(input string tag);
    $display("%s: %0d tiles taken, %0d groups issued (%0d slots, %0d markers), %0d MAC, %0d acc",
             tag, n_acc_tiles, n_issued, n_slots, n_markers, n_mac, n_acc);
    $display("%s: model %0d full, %0d partial, %0d marker groups, %0d split tiles, %0d %s",
             tag, model.n_full, model.n_part, model.n_marker, model.n_split, model.n_pois,
             "poisoned slots");
    $display("%s: %0d jobs, %0d null tiles, %0d empty segments; %0d offer-wait cycles,",
             tag, gen.n_jobs, gen.n_null, gen.n_empty_seg, n_offer_wait);
    $display("%s: %0d barrier-hold cycles, %0d late releases of %0d; %0d flushes, %0d resets,",
             tag, n_barrier_hold, win.n_late, win.n_release, n_flush, n_reset);
    $display("%s: %0d cycles a late release held back a waiting group; %0d %s", tag,
             n_barrier_block, n_dropped, "expected groups dropped by flush or reset");
  endtask

  // the stimulus must have reached what the test claims to cover
  task automatic require(input bit cond, input string what);
    if (!cond) fail({"coverage: ", what});
  endtask

  `include "ri_tb_bsch_t_traffic.svh"
  `include "ri_tb_bsch_t_sweep.svh"
  `include "ri_tb_bsch_t_flush.svh"
  `include "ri_tb_bsch_t_reset.svh"
  `include "ri_tb_bsch_t_perf.svh"
  `include "ri_tb_bsch_t_bf16.svh"
  `include "ri_tb_bsch_t_tqpar.svh"
  `include "ri_tb_bsch_t_int4.svh"
  `include "ri_tb_bsch_t_scbpar.svh"
  `include "ri_tb_bsch_t_scbhold.svh"
  `include "ri_tb_bsch_t_wpois.svh"
  `include "ri_tb_bsch_t_fp8.svh"

  // ---------------------------------------------------------------- main
  initial begin
    string test_name;
    int    seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    trace = $test$plusargs("TRACE");
    $display("ri_tb_bsch: test %s seed %0d, %s: %0d slots, %0d tiles per bundle", test_name, seed,
             CFG_NAME, S, TPC);
    cyc            = 0;
    errors         = 0;
    first_error    = "";
    watchdog       = 400000;
    checking       = 1'b0;
    model          = new();
    gen            = new();
    win            = new();
    fmt            = new(0);
    bundle_n       = 0;
    jobs_left      = 0;
    barrier[0]     = 1'b0;
    barrier[1]     = 1'b0;
    max_pend_id    = -1;
    pend_h1        = 1'b0;
    pend_h2        = 1'b0;
    last_progress  = 0;
    gap_pct        = 20;
    long_gap_pm    = 3;
    long_gap_max   = 60;
    gap_left       = 0;
    max_bundle     = 1'b0;
    flush_req      = 1'b0;
    rst_req        = 0;
    n_issued       = 0;
    n_slots        = 0;
    n_markers      = 0;
    n_mac          = 0;
    n_acc          = 0;
    n_acc_tiles    = 0;
    n_offer_wait   = 0;
    n_barrier_hold = 0;
    n_barrier_block = 0;
    n_flush        = 0;
    n_reset        = 0;
    n_dropped      = 0;
    last_fire_cyc  = 0;
    layer          = rand_layer();
    layer.dtype    = DT_INT8;
    layer.wt_int4  = 1'b0;
    // the FP8 fields stay clear unless an FP8 test sets them
    layer.fp8      = 1'b0;
    layer.act_e5m2 = 1'b0;
    layer.wt_e5m2  = 1'b0;
    layer.out_fp8  = 1'b0;
    layer.out_e5m2 = 1'b0;
    layer.e5m2_inf = 1'b0;
    model.dtype    = DT_INT8;
    flush          = 1'b0;
    csr            = '0;
    allow_err      = 1'b0;
    n_inj_done     = 0;
    flush_bad_take = 1'b0;
    n_scb_hold     = 0;
    n_scb_flush    = 0;
    sp_prev        = null;
    n_dep_seen     = 0;
    n_dep_wait     = 0;
    n_f8_ilv       = 0;
    n_b2b_check    = 0;
    n_bubble       = 0;
    g4_prev        = null;
    n_gdep_seen    = 0;
    n_gdep_wait    = 0;
    n_g4_b2b       = 0;
    rq_armed       = 1'b0;
    rec_held       = 1'b0;
    tile_seq       = 0;
    rec_lead_max   = 8;
    rec_late_pct   = 0;
    rec_late_max   = 20;
    n_rec_taken    = 0;
    n_rec_late     = 0;
    n_rec_hold     = 0;
    n_wsc_wait     = 0;
    wsc_valid      = 1'b0;
    wsc            = '0;
    tile_valid     = '0;
    win_full       = '0;
    // start from the random initial state, then reset
    rst_n          = 1'b1;
    #1;
    rst_req        = 3;
    rst_n          = 1'b0;
    fork
      begin
        run(4);
        case (test_name)
          "random":  t_traffic("random");
          "dense":   t_traffic("dense");
          "single":  t_traffic("single");
          "absent":  t_traffic("absent");
          "winfull": t_traffic("winfull");
          "sweep":   t_sweep();
          "flush":   t_flush();
          "reset":   t_reset();
          "perf":    t_perf();
          "bf16", "bf16_rows", "bf16_dense", "bf16_flush": t_bf16(test_name);
          "tqpar":   t_tqpar();
          "int4_a8", "int4_a16", "int4_space_a8", "int4_space_a16", "int4_late_a8",
          "int4_late_a16", "int4_null_a8", "int4_null_a16", "int4_flush": t_int4(test_name);
          "int4_gqpar": t_int4_gqpar();
          "int4_scbpar": t_int4_scbpar();
          "int4_scbhold": t_int4_scbhold();
          "wpois":   t_wpois();
          "fp8", "fp8_rows", "fp8_dense", "fp8_flush": t_fp8(test_name);
          default:   fail($sformatf("unknown test '%s'", test_name));
        endcase
      end
      begin
        wait (cyc >= watchdog);
        fail($sformatf("watchdog: %0d cycles", watchdog));
      end
    join_any
    if (exp_q.size() != 0 || mac_due.size() != 0 || acc_due.size() != 0)
      fail($sformatf("%0d groups never issued, %0d MAC and %0d accumulator outputs missing",
                     exp_q.size(), mac_due.size(), acc_due.size()));
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors, first: %s", errors, first_error);
    $finish;
  end
endmodule
