// ri_tb_wsd: unit testbench of the weight stream decoder (ri_wsd_top), written from the
// data formats chapter (Weight image, INT4 weights, Scale table, format checks), the
// dataflow chapter (Loop nest, Weight groups) and the interfaces chapter (tile_t, wsc_t,
// wsd_job_t, layer_t). A scratchpad responder model serves the metadata port and both
// value ports (ready high in a random +RDY percent of cycles, data SPM_RD_LAT cycles
// after acceptance, poison per 64-bit sub-word); the images are encoded by the bench's
// own encoder (ri_tb_wsd_img) and the jobs follow the loop nest (ri_tb_wsd_jobs). Checks:
//   every delivered tile against the expected stream (ri_tb_wsd_model), field by field
//     (pattern, count, tcol, entry, seg_last, gend, job_last, pg_last, buf_id, bank,
//     all 16 values, and the poison of each value: poison[j] set exactly when value j's
//     byte lies in a poisoned sub-word), null tiles included;
//   every scale record taken against the expected records (poison, entry, four scales);
//     the bench takes a record only after its group-end tile was delivered, as the
//     scheduler does, and then requires o_wsc_valid (offered no later than the tile);
//   no o_err unless the test expects it; o_idle once the stream is done.
// Tests (+TEST=): stream (INT8 or INT4 images, with or without gend, random sparsity,
// ranges, backpressure, poisoned values and scale records), valbytes (VAL_BYTES on an
// INT4 image), perf (INT4 against INT8 cycles for the same tiles), scqpar (parity of the
// scale-record queue, data and control field), stpar (parity of the cursor valid bits and
// the epoch, injected through the register fields), pre (preload of the next command's
// base table, decoy announcements), wpois (tiles with values from clean and poisoned
// sub-words). One task per file.
// +SEED=n seeds the generators. The last line is RESULT: PASS or RESULT: FAIL <reason>.
module ri_tb_wsd;
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_tb_wsd_pkg::*;

  localparam int unsigned STALL_LIMIT = 20000;  // cycles without a tile while work waits

  // ---------------------------------------------------------------- DUT
  logic                              clk;
  logic                              rst_n;
  layer_t                            layer;
  logic                              pre_valid;  // next command announced (preload)
  layer_t                            pre_layer;
  csr_t                              csr;
  logic                              inj_done;
  logic                              job_valid;
  logic                              job_ready;
  wsd_job_t                          job;
  logic                              meta_valid;
  logic                              meta_ready;
  logic     [  WA-1:0]               meta_addr;
  logic                              meta_rsp_valid;
  logic     [CFG.WORD_BITS-1:0]      meta_rsp_data;
  logic     [NSUB-1:0]               meta_rsp_poison;
  logic     [     1:0]               val_valid;
  logic     [     1:0]               val_ready;
  logic     [     1:0][WA-1:0]       val_addr;
  logic     [     1:0]               val_rsp_valid;
  logic     [     1:0][CFG.WORD_BITS-1:0] val_rsp_data;
  logic     [     1:0][NSUB-1:0]     val_rsp_poison;
  logic     [ TPC-1:0]               tile_valid;
  tile_t    [ TPC-1:0]               tile;
  logic                              tile_ready;
  logic                              wsc_valid;
  wsc_t                              wsc;
  logic                              wsc_ready;  // to the DUT: a record is owed and taken
  logic                              wsc_rdy_r;  // random part of it
  logic                              flush;
  logic                              idle;
  err_evt_t                          err;

  ri_wsd_top #(
      .CFG(CFG)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_layer          (layer),
      .i_pre_valid      (pre_valid),
      .i_pre_layer      (pre_layer),
      .i_csr            (csr),
      .o_inj_done       (inj_done),
      .i_job_valid      (job_valid),
      .o_job_ready      (job_ready),
      .i_job            (job),
      .o_meta_valid     (meta_valid),
      .i_meta_ready     (meta_ready),
      .o_meta_addr      (meta_addr),
      .i_meta_rsp_valid (meta_rsp_valid),
      .i_meta_rsp_data  (meta_rsp_data),
      .i_meta_rsp_poison(meta_rsp_poison),
      .o_val_valid      (val_valid),
      .i_val_ready      (val_ready),
      .o_val_addr       (val_addr),
      .i_val_rsp_valid  (val_rsp_valid),
      .i_val_rsp_data   (val_rsp_data),
      .i_val_rsp_poison (val_rsp_poison),
      .o_tile_valid     (tile_valid),
      .o_tile           (tile),
      .i_tile_ready     (tile_ready),
      .o_wsc_valid      (wsc_valid),
      .o_wsc            (wsc),
      .i_wsc_ready      (wsc_ready),
      .i_flush          (flush),
      .o_idle           (idle),
      .o_err            (err)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------- state of the bench
  ri_tb_wsd_img   img;
  ri_tb_wsd_jobs  jobs;
  ri_tb_wsd_model mdl;
  wsd_job_t       jq[$];  // jobs not yet offered
  int unsigned    rdy_pct;  // scratchpad port ready percentage
  int unsigned    trdy_pct;  // tile and record ready percentage
  int unsigned    errors;
  int unsigned    n_tiles;  // tiles checked
  int unsigned    n_null;  // null tiles checked
  int unsigned    n_gnull;  // null tiles with gend checked
  int unsigned    n_recs;  // records checked
  int unsigned    n_rpois;  // poisoned records checked
  int unsigned    n_tpois;  // tiles checked with a poisoned value
  int unsigned    n_tmix;  // tiles checked with clean and poisoned values
  int unsigned    owed;  // group-end tiles delivered whose record is not taken yet
  bit             expect_err;  // a test expects o_err
  bit             check_owed;
  err_evt_t       err_seen[$];
  longint unsigned cyc;
  longint unsigned last_tile_cyc;
  // Scale-record queue parity flip (t_scqpar): record inj_rec's push, field inj_field.
  bit              inj_on;
  int unsigned     inj_rec;
  int unsigned     inj_field;
  int unsigned     n_push;  // records pushed into the queue
  bit              inj_done_seen;
  int unsigned     pois_rec;  // record index expected poisoned by the flip (or none)

  // Scratchpad image: bytes and poisoned sub-words (set from the image before a command).
  byte unsigned   spm[int unsigned];
  bit             spm_pois[int unsigned];

  function automatic logic [CFG.WORD_BITS-1:0] spm_word(int unsigned wa);
    logic [CFG.WORD_BITS-1:0] w;
    for (int unsigned b = 0; b < WBY; b++) begin
      int unsigned a;
      a = wa * WBY + b;
      w[8*b+:8] = spm.exists(a) ? spm[a] : 8'h00;
    end
    return w;
  endfunction

  function automatic logic [NSUB-1:0] spm_wpois(int unsigned wa);
    logic [NSUB-1:0] p;
    for (int unsigned s = 0; s < NSUB; s++) p[s] = spm_pois.exists(wa * NSUB + s);
    return p;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR [%0d]: %s", cyc, msg);
  endfunction

  // ---------------------------------------------------------------- scratchpad ports
  // Three ports (0 metadata, 1 and 2 value): a request taken in cycle t returns its word
  // in cycle t + SPM_RD_LAT.
  logic [2:0]                     p_valid;
  logic [2:0][WA-1:0]             p_addr;
  logic [2:0]                     p_ready;
  logic [2:0][SPM_RD_LAT-1:0]     pl_v;
  int unsigned                    pl_a[3][SPM_RD_LAT];

  assign p_valid    = {val_valid[1], val_valid[0], meta_valid};
  assign p_addr     = {val_addr[1], val_addr[0], meta_addr};
  assign meta_ready = p_ready[0];
  assign val_ready  = p_ready[2:1];

  always @(posedge clk) begin
    for (int p = 0; p < 3; p++) begin
      pl_v[p] <= {pl_v[p][SPM_RD_LAT-2:0], p_valid[p] && p_ready[p]};
      pl_a[p][0] <= int'(p_addr[p]);
      for (int s = 1; s < SPM_RD_LAT; s++) pl_a[p][s] <= pl_a[p][s-1];
      p_ready[p] <= ($urandom_range(0, 99) < rdy_pct);
    end
    if (!rst_n) pl_v <= '0;
  end

  always_comb begin
    meta_rsp_valid  = pl_v[0][SPM_RD_LAT-1];
    meta_rsp_data   = spm_word(pl_a[0][SPM_RD_LAT-1]);
    meta_rsp_poison = spm_wpois(pl_a[0][SPM_RD_LAT-1]);
    for (int p = 0; p < 2; p++) begin
      val_rsp_valid[p]  = pl_v[p+1][SPM_RD_LAT-1];
      val_rsp_data[p]   = spm_word(pl_a[p+1][SPM_RD_LAT-1]);
      val_rsp_poison[p] = spm_wpois(pl_a[p+1][SPM_RD_LAT-1]);
    end
  end

  // ---------------------------------------------------------------- jobs
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      job_valid <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        job_valid <= 1'b0;
      end
      if ((!job_valid || job_ready) && jq.size() != 0 && $urandom_range(0, 99) < 90) begin
        job       <= jq.pop_front();
        job_valid <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- tiles and records
  function automatic string tstr(tile_t t, logic [15:0] pv);
    return $sformatf({"pat=%h cnt=%0d tcol=%0d ent=%0d sl=%0d ge=%0d jl=%0d pl=%0d buf=%0d ",
                      "bank=%0d pois=%h v0=%h v1=%h"}, t.pattern, t.count, t.tcol, t.entry,
                     t.seg_last, t.gend, t.job_last, t.pg_last, t.buf_id, t.bank, pv,
                     t.vals[0], t.vals[1]);
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
    tile_ready <= ($urandom_range(0, 99) < trdy_pct);
    wsc_rdy_r  <= ($urandom_range(0, 99) < trdy_pct);
    if (rst_n && !flush) begin
      int unsigned owed_nxt;
      owed_nxt = owed;
      if (check_owed && owed != 0 && !wsc_valid) begin
        fail("scale record not offered after its group-end tile was delivered");
      end
      if (wsc_valid && wsc_ready) begin
        if (mdl.rq.size() == 0) begin
          fail("scale record beyond the expected records");
        end else begin
          wsc_t x;
          x = mdl.rq.pop_front();
          if (n_recs == pois_rec) x.poison = 1'b1;
          if (wsc != x) begin
            fail($sformatf("record %0d: got pois=%0d ent=%0d sc=%h, expected pois=%0d ent=%0d sc=%h",
                           n_recs, wsc.poison, wsc.entry, wsc.scale, x.poison, x.entry,
                           x.scale));
          end
          n_recs++;
          if (x.poison) n_rpois++;
        end
        owed_nxt--;
      end
      if (tile_ready) begin
        for (int k = 0; k < TPC; k++) begin
          if (tile_valid[k]) begin
            last_tile_cyc <= cyc;
            if (mdl.tq.size() == 0) begin
              fail($sformatf("tile beyond the expected stream: %s",
                             tstr(tile[k], 16'(tile[k].poison))));
            end else begin
              tile_t       x;
              tile_t       g;
              logic [15:0] xp;
              logic [15:0] gp;
              x = mdl.tq.pop_front();
              xp = mdl.pq.pop_front();
              g = tile[k];
              gp = 16'(g.poison);
              g.poison = '0;
              if (g != x || gp != xp) begin
                fail($sformatf("tile %0d: got %s\n   expected %s", n_tiles, tstr(g, gp),
                               tstr(x, xp)));
              end
              if (x.count == 0) n_null++;
              if (x.count == 0 && x.gend) n_gnull++;
              if (xp != '0) n_tpois++;
              if (xp != '0 && xp != 16'((17'h1 << x.count) - 1)) n_tmix++;
              if (x.seg_last && x.gend) owed_nxt++;
            end
            n_tiles++;
          end
        end
      end
      owed <= owed_nxt;
    end
    if (rst_n && err.valid) begin
      err_seen.push_back(err);
      if (!expect_err) begin
        fail($sformatf("unexpected o_err cls=%0d info=%h addr=%h", err.cls, err.info, err.addr));
      end
    end
  end

  // Records are taken only while some delivered group-end tile waits for its record, as
  // the scheduler takes a record when it closes the segment of that tile.
  assign wsc_ready = wsc_rdy_r && (owed != 0);

  // Flip of the scale-record queue's stored parity at push inj_rec: forced for the push
  // cycle (seen at the falling edge, once the push is settled), released after the edge.
  always @(negedge clk) begin
    if (rst_n && inj_on && u_dut.sc_push && u_dut.sc_ready && !flush) begin
      if (n_push == inj_rec) begin
        if (inj_field == 0) force u_dut.scq_flip_data = 1'b1;
        else force u_dut.scq_flip_ctrl = 1'b1;
        inj_done_seen = 1'b1;
      end
      n_push = n_push + 1;
    end
  end
  always @(posedge clk) begin
    #1;
    release u_dut.scq_flip_data;
    release u_dut.scq_flip_ctrl;
  end

  // Base-table wait of a job (measured only, Throughput): cycles from a job taken with a
  // table to load until the walk may start (walker need_ld_r), with the job's br_cnt.
  longint unsigned tw_t0;
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (u_dut.u_walker.job_vld_r && u_dut.u_walker.need_ld_r && tw_t0 == 0) tw_t0 = cyc;
      if (tw_t0 != 0 && !(u_dut.u_walker.job_vld_r && u_dut.u_walker.need_ld_r)) begin
        $display("table wait: %0d cycles, br_cnt %0d", cyc - tw_t0,
                 u_dut.u_walker.job_r.br_cnt);
        tw_t0 = 0;
      end
    end
  end

  // ---------------------------------------------------------------- utilities
  task automatic reset_dut();
    rst_n = 1'b0;
    flush = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Layer fields of an image (formats and interfaces chapters).
  function automatic layer_t mk_layer(ri_tb_wsd_img im, int unsigned ks, bit bf16 = 1'b0);
    layer_t l;
    l              = '0;
    l.mode         = MODE_MATMUL;
    l.dtype        = bf16 ? DT_BF16 : DT_INT8;
    l.wt_ptr_base  = SPM_AW'(im.wt_base);
    l.wt_hdr_base  = SPM_AW'(im.hdr_base);
    l.wt_col_base  = SPM_AW'(im.col_base);
    l.wt_val_base  = SPM_AW'(im.val_base);
    l.wt_tiles     = 20'(im.tiles);
    l.wt_val_bytes = 20'(im.val_bytes);
    l.br_total     = 16'(im.br);
    l.kc_total     = 16'(im.kc);
    l.wt_int4      = im.int4;
    l.gsel         = 2'(im.gsel);
    l.scale_base   = SPM_AW'(im.scale_base);
    l.scale_pitch  = 12'(im.scale_pitch);
    l.ks_cols      = 5'(ks);
    l.fp_acc       = im.int4;
    return l;
  endfunction

  // K-slice of the layer (dataflow chapter): WIN_CH/4 with INT8 activations, WIN_CH/8 with
  // BF16 activations (W4A16), with INT4 weights at most G/4.
  function automatic int unsigned ks_of(bit int4, int unsigned gsel, bit bf16 = 1'b0);
    int unsigned g4;
    int unsigned ka;
    g4 = (32 << gsel) / 4;
    ka = bf16 ? KS8 / 2 : KS8;
    return (int4 && g4 < ka) ? g4 : ka;
  endfunction

  function automatic void load_spm(ri_tb_wsd_img im);
    spm.delete();
    spm_pois.delete();
    foreach (im.mem[a]) spm[a] = im.mem[a];
    foreach (im.pois[s]) spm_pois[s] = 1'b1;
  endfunction

  // Runs one command: layer, jobs, waits until every expected tile and record is through
  // and the decoder is idle (or stalls). Returns the cycles from the first job offered to
  // the last tile taken.
  task automatic run_cmd(ri_tb_wsd_img im, ri_tb_wsd_jobs jb, output longint unsigned cycles,
                         input bit bf16 = 1'b0);
    longint unsigned t0;
    longint unsigned idle_cyc;
    load_spm(im);
    mdl = new();
    mdl.build(im, jb);
    layer <= mk_layer(im, jb.ks, bf16);
    repeat (3) @(posedge clk);
    t0 = cyc;
    last_tile_cyc = cyc;
    foreach (jb.q[i]) jq.push_back(jb.q[i]);
    idle_cyc = 0;
    while (1) begin
      @(posedge clk);
      if (mdl.tq.size() == 0 && mdl.rq.size() == 0 && jq.size() == 0 && !job_valid && idle) begin
        break;
      end
      if (cyc - last_tile_cyc > STALL_LIMIT) begin
        fail($sformatf("stall: %0d tiles and %0d records expected, jobs left %0d, idle %0d",
                       mdl.tq.size(), mdl.rq.size(), jq.size(), idle));
        break;
      end
    end
    cycles = last_tile_cyc - t0;
  endtask

  `include "ri_tb_wsd_t_stream.svh"
  `include "ri_tb_wsd_t_valbytes.svh"
  `include "ri_tb_wsd_t_perf.svh"
  `include "ri_tb_wsd_t_scqpar.svh"
  `include "ri_tb_wsd_t_stpar.svh"
  `include "ri_tb_wsd_t_pre.svh"
  `include "ri_tb_wsd_t_wpois.svh"

  // ---------------------------------------------------------------- main
  initial begin
    string       test;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test)) test = "stream";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("RDY=%d", rdy_pct)) rdy_pct = 75;
    if (!$value$plusargs("TRDY=%d", trdy_pct)) trdy_pct = 75;
    csr        = '0;
    layer      = '0;
    pre_valid  = 1'b0;
    pre_layer  = '0;
    job        = '0;
    job_valid  = 1'b0;
    tile_ready = 1'b0;
    wsc_rdy_r  = 1'b0;
    p_ready    = '0;
    errors     = 0;
    tw_t0      = 0;
    owed       = 0;
    cyc        = 0;
    check_owed = 1'b1;
    expect_err = 1'b0;
    inj_on     = 1'b0;
    n_push     = 0;
    inj_done_seen = 1'b0;
    pois_rec   = 32'hFFFF_FFFF;
    $display("ri_tb_wsd: config %s, test %s, seed %0d", CFG_NAME, test, seed);
    reset_dut();
    case (test)
      "stream":   t_stream();
      "valbytes": t_valbytes();
      "perf":     t_perf();
      "scqpar":   t_scqpar();
      "stpar":    t_stpar();
      "pre":      t_pre();
      "wpois":    t_wpois();
      default:    fail($sformatf("unknown test %s", test));
    endcase
    repeat (5) @(posedge clk);
    $display({"checked: %0d tiles (%0d null, %0d null with gend, %0d with poisoned values, %0d ",
              "of them with clean values too), %0d records (%0d poisoned)"}, n_tiles, n_null,
             n_gnull, n_tpois, n_tmix, n_recs, n_rpois);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'd400_000_000);
    $display("RESULT: FAIL timeout");
    $finish;
  end
endmodule
