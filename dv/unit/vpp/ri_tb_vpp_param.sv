// ri_tb_vpp_param: unit bench of the post-processor's parameter reader (ri_vpp_param)
// behind its read-port arbiter (ri_vpp_rdarb, second requester idle). A scratchpad
// model with random read ready answers every accepted read SPM_RD_LAT cycles later
// from a random memory image. Commands of several passes, each pass with several jobs
// (pixel groups) of the same records, run back to back; a random consumer pops the
// records. Checked against the image, computed in the bench: every record's 128 bits and
// poison; the table words written (count, entry index, data) on a command's first job;
// the number of record-word reads per job (the chapter's record cache: a pass's first
// job reads all its words, a later job of the same pass at Vision-inference none; at
// Sensor-hub, no cache, every job reads them); after a flush the next job reads again;
// a command on the previous command's parameter region, rewritten in between, reads it
// again and gets the new records.
// Injection: a job of one in four inverts the parity of one word stored in the response
// FIFO; exactly one o_perr and the poison of that word's records are expected.
// Ends with RESULT.
module ri_tb_vpp_param;
  import ri_cfg_pkg::*;
  import ri_pkg::*;

  localparam cfg_t CFG = `ifdef RI_CONFIG_SENSOR CFG_SENSOR `else CFG_VISION `endif;
  localparam int unsigned WB = CFG.WORD_BITS;
  localparam int unsigned NBY = WB / 8;
  localparam int unsigned NSUB = WB / SUB_BITS;
  localparam int unsigned WA = spm_waddr_w(CFG);
  localparam int unsigned LB = $clog2(NBY);
  localparam int unsigned E = acc_entries(CFG);
  localparam bit CACHED = (WB >= 128);
  localparam int unsigned TBL_BYTES = PWL_ENTRIES * PWL_ENT_BYTES;

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               flush = 1'b0;
  logic                               start = 1'b0;
  logic                               first = 1'b0;
  logic                  [SPM_AW-1:0] base;
  logic                  [       9:0] nrec;
  logic                               tbl_load = 1'b0;
  logic                  [SPM_AW-1:0] tbl_base;
  logic                               p_rd_valid;
  logic                               p_rd_ready;
  logic                  [    WA-1:0] p_rd_addr;
  logic                               p_rd_tag;
  logic                               prm_acc;
  logic                               res_acc;
  logic                  [       0:0] acc_tag;
  logic                               rsp_mine;
  logic                               rsp_store;
  logic                               flip = 1'b0;
  logic                               tbl_wr;
  logic                  [       7:0] tbl_idx;
  logic                  [    WB-1:0] tbl_data;
  logic                  [  NSUB-1:0] tbl_pois;
  logic                               rec_valid;
  ch_param_t                          rec;
  logic                               rec_pois;
  logic                               perr;
  logic                               rec_pop;
  logic                               busy;
  logic                               rd_busy;
  logic                               rd_valid;
  logic                               rd_ready;
  logic                  [    WA-1:0] rd_addr;
  logic                               arb_busy;
  logic                  [    WB-1:0] rsp_data;
  logic                  [  NSUB-1:0] rsp_pois;
  logic                               lat_v    [SPM_RD_LAT];  // response pipeline
  logic                  [    WB-1:0] lat_d    [SPM_RD_LAT];

  always #1 clk = !clk;

  ri_vpp_param #(
      .CFG(CFG)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (flush),
      .i_start        (start),
      .i_first        (first),
      .i_base         (base),
      .i_nrec         (nrec),
      .i_tbl_load     (tbl_load),
      .i_tbl_base     (tbl_base),
      .o_rd_valid     (p_rd_valid),
      .i_rd_ready     (p_rd_ready),
      .o_rd_addr      (p_rd_addr),
      .o_rd_tag       (p_rd_tag),
      .i_acc          (prm_acc),
      .i_acc_tag      (acc_tag[0]),
      .i_rd_rsp_data  (rsp_data),
      .i_rd_rsp_poison(rsp_pois),
      .o_rsp_mine     (rsp_mine),
      .o_rsp_store    (rsp_store),
      .i_rsp_flip     (flip),
      .o_tbl_wr       (tbl_wr),
      .o_tbl_wr_idx   (tbl_idx),
      .o_tbl_wr_data  (tbl_data),
      .o_tbl_wr_poison(tbl_pois),
      .o_rec_valid    (rec_valid),
      .o_rec          (rec),
      .o_rec_poison   (rec_pois),
      .o_perr         (perr),
      .i_rec_pop      (rec_pop),
      .o_busy         (busy),
      .o_rd_busy      (rd_busy)
  );

  ri_vpp_rdarb #(
      .CFG  (CFG),
      .TAG_W(1)
  ) u_arb (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_flush    (flush),
      .i_prm_valid(p_rd_valid),
      .o_prm_ready(p_rd_ready),
      .i_prm_addr (p_rd_addr),
      .i_prm_tag  (p_rd_tag),
      .i_res_valid(1'b0),
      .o_res_ready(),
      .i_res_addr ('0),
      .i_res_tag  ('0),
      .o_rd_valid (rd_valid),
      .i_rd_ready (rd_ready),
      .o_rd_addr  (rd_addr),
      .o_prm_acc  (prm_acc),
      .o_res_acc  (res_acc),
      .o_acc_tag  (acc_tag),
      .o_busy     (arb_busy)
  );

  // ------------------------------------------------------------ scratchpad model
  logic [WB-1:0] mem[logic [WA-1:0]];
  int            rd_pct = 70;
  int            n_rec_rd;  // record-word reads accepted in the current job
  int            n_tbl_rd;
  int            n_tbl_wr;
  int            n_push;  // record words stored into the response FIFO in the current job
  logic [WA-1:0] rec_lo;  // record words of the current job
  logic [WA-1:0] rec_hi;
  int            errs = 0;
  int            n_jobs = 0;  // jobs run
  int            n_hits = 0;  // jobs expected to take their records from the cache
  int            n_inj = 0;  // jobs with an injected word
  int            n_inj_hit = 0;  // ... of which cached jobs

  function automatic logic [WB-1:0] word_of(logic [WA-1:0] a);
    if (!mem.exists(a)) begin
      logic [WB-1:0] w;
      for (int i = 0; i < WB / 32; i++) w[32*i+:32] = $urandom();
      mem[a] = w;
    end
    return mem[a];
  endfunction

  always_ff @(posedge clk) begin
    rd_ready <= ($urandom_range(99) < rd_pct);
  end

  always_ff @(posedge clk) begin
    lat_v[0] <= rd_valid && rd_ready;
    lat_d[0] <= (rd_valid && rd_ready) ? word_of(rd_addr) : '0;
    for (int k = 1; k < SPM_RD_LAT; k++) begin
      lat_v[k] <= lat_v[k-1];
      lat_d[k] <= lat_d[k-1];
    end
    if (rst_n && rsp_store) n_push++;
    // the read kind travels as the arbiter's tag (1: table word)
    if (rst_n && prm_acc) begin
      if (!acc_tag[0]) n_rec_rd++;
      else n_tbl_rd++;
      if (!acc_tag[0] && (WA'(rd_addr - rec_lo) > WA'(rec_hi - rec_lo))) begin
        errs++;
        $display("ERROR record read of word %h outside %h..%h", rd_addr, rec_lo, rec_hi);
      end
    end
    if (rst_n && tbl_wr) n_tbl_wr++;
  end

  always_comb begin
    rsp_data = lat_d[SPM_RD_LAT-1];
    rsp_pois = '0;
  end

  // ------------------------------------------------------------ table check
  logic [SPM_AW-1:0] tb_base;

  always_ff @(posedge clk) begin
    if (rst_n && tbl_wr) begin
      for (int s = 0; s < NSUB; s++) begin
        int e;
        e = int'($signed(tbl_idx)) + s;
        if (e >= 0 && e < PWL_ENTRIES) begin
          logic [SPM_AW-1:0] ba;
          logic [WB-1:0] w;
          ba = tb_base + SPM_AW'(8 * e);
          w  = word_of(WA'(ba[SPM_AW-1:LB]));
          if (tbl_data[64*s+:64] != w[8*ba[LB-1:0]+:64]) begin
            errs++;
            $display("ERROR table entry %0d data %h expected %h", e, tbl_data[64*s+:64],
                     w[8*ba[LB-1:0]+:64]);
          end
        end
      end
    end
  end

  // ------------------------------------------------------------ record consumer
  int            n_pop;
  int            n_perr;
  int            pop_pct = 80;
  logic          pop_r;
  logic [WA-1:0] flip_word;  // word whose FIFO copy was stored with inverted parity
  bit            flipped;

  always_ff @(posedge clk) pop_r <= ($urandom_range(99) < pop_pct);
  assign rec_pop = rec_valid && pop_r;

  always_ff @(posedge clk) begin
    if (rst_n && perr) n_perr++;
    if (rst_n && rec_valid && rec_pop) begin
      logic [SPM_AW-1:0] ra;
      logic [127:0] exp_bits;
      logic exp_pois;
      ra = base + SPM_AW'(16 * n_pop);
      if (WB >= 128) begin
        logic [WB-1:0] w;
        w = word_of(WA'(ra[SPM_AW-1:LB]));
        exp_bits = w[8*ra[LB-1:0]+:128];
        exp_pois = flipped && (WA'(ra[SPM_AW-1:LB]) == flip_word);
      end else begin
        exp_bits = {word_of(WA'(ra[SPM_AW-1:LB]) + WA'(1)), word_of(WA'(ra[SPM_AW-1:LB]))};
        exp_pois = flipped && ((WA'(ra[SPM_AW-1:LB]) == flip_word)
                               || (WA'(ra[SPM_AW-1:LB]) + WA'(1) == flip_word));
      end
      if (128'(rec) != exp_bits || rec_pois != exp_pois) begin
        errs++;
        $display("ERROR record %0d at %h: %h poison %0d, expected %h poison %0d", n_pop, ra,
                 128'(rec), rec_pois, exp_bits, exp_pois);
      end
      n_pop++;
    end
  end

  // ------------------------------------------------------------ jobs
  task automatic run_job(logic [SPM_AW-1:0] b, int n, bit f, bit tl, logic [SPM_AW-1:0] tbase,
                         int exp_rec_words, bit inject);
    logic [SPM_AW-1:0] last;
    int ntw;
    last = b + SPM_AW'(16 * n) - SPM_AW'(1);
    ntw = int'((tbase + SPM_AW'(TBL_BYTES - 1)) >> LB) - int'(tbase >> LB) + 1;
    @(negedge clk);
    base = b;
    nrec = 10'(n);
    first = f;
    tbl_load = tl;
    tbl_base = tbase;
    tb_base = tbase;
    rec_lo = WA'(b[SPM_AW-1:LB]);
    rec_hi = WA'(last[SPM_AW-1:LB]);
    n_rec_rd = 0;
    n_tbl_rd = 0;
    n_tbl_wr = 0;
    n_push = 0;
    n_pop = 0;
    n_perr = 0;
    flipped = 0;
    start = 1'b1;
    if ($test$plusargs("DBG"))
      $display("[%0t] job base %h nrec %0d first %0d table %0d", $time, b, n, f, tl);
    @(negedge clk);
    start = 1'b0;
    while (n_pop < n) begin
      if (inject && !flipped && rsp_store && $urandom_range(3) == 0) begin
        // invert the parity of the word stored now: find it from the pop count
        flip = 1'b1;
        flipped = 1;
        flip_word = WA'(rec_lo) + WA'(n_push);
        @(negedge clk);
        flip = 1'b0;
      end else begin
        @(negedge clk);
      end
    end
    while (busy || arb_busy) @(negedge clk);
    n_jobs++;
    if (exp_rec_words == 0) n_hits++;
    if (flipped) n_inj++;
    if (flipped && exp_rec_words == 0) n_inj_hit++;
    if (n_rec_rd != exp_rec_words) begin
      errs++;
      $display("ERROR job base %h nrec %0d first %0d: %0d record words read, expected %0d", b,
               n, f, n_rec_rd, exp_rec_words);
    end
    if (tl && n_tbl_wr != ntw) begin
      errs++;
      $display("ERROR table: %0d words written, expected %0d", n_tbl_wr, ntw);
    end
    if (n_perr != (flipped ? 1 : 0)) begin
      errs++;
      $display("ERROR %0d parity reports, expected %0d", n_perr, flipped ? 1 : 0);
    end
  endtask

  initial begin
    int seed;
    int ncmd;
    int nwords;
    int n_reuse = 0;
    logic [SPM_AW-1:0] pbase;
    int out_c;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    ncmd = 10;
    for (int c = 0; c < ncmd; c++) begin
      int npass;
      int ngrp;
      if (c > 0 && $urandom_range(2) == 0) begin
        // the same parameter region again, rewritten by software between the commands:
        // the command's first job must read it again
        for (int a = 0; a <= 16 * out_c + TBL_BYTES; a += NBY) begin
          mem.delete(WA'((pbase + SPM_AW'(a)) >> LB));
        end
        n_reuse++;
      end else begin
        out_c = $urandom_range(4 * E * 2, 1);
        pbase = SPM_AW'(16 * $urandom_range(2000));
      end
      npass = (out_c + 4 * E - 1) / (4 * E);
      ngrp  = $urandom_range(4, 1);
      rd_pct = $urandom_range(100, 30);
      pop_pct = $urandom_range(100, 40);
      for (int q = 0; q < npass; q++) begin
        int ch0;
        int n;
        logic [SPM_AW-1:0] b;
        logic [SPM_AW-1:0] last;
        ch0 = q * 4 * E;
        n = (out_c - ch0 > 4 * E) ? 4 * E : out_c - ch0;
        b = pbase + SPM_AW'(16 * ch0);
        last = b + SPM_AW'(16 * n) - SPM_AW'(1);
        nwords = int'(last[SPM_AW-1:LB]) - int'(b[SPM_AW-1:LB]) + 1;
        for (int g = 0; g < ngrp; g++) begin
          bit f;
          bit tl;
          bit hit;
          bit inj;
          f = (q == 0 && g == 0);
          tl = f && ($urandom_range(1) == 1);
          hit = CACHED && (g > 0) && (nwords <= 4 * E * 128 / WB);
          inj = ($urandom_range(3) == 0);
          run_job(b, n, f, tl, pbase + SPM_AW'(16 * out_c), hit ? 0 : nwords, inj);
        end
        // a flush between passes: the next job of this pass must read its records again
        if (q == npass - 1 && c % 2 == 1) begin
          @(negedge clk);
          flush = 1'b1;
          @(negedge clk);
          flush = 1'b0;
          run_job(b, n, 1'b0, 1'b0, pbase, nwords, 1'b0);
        end
      end
    end
    $display("jobs %0d, from the cache %0d, injected %0d (%0d from the cache), %0d commands on a rewritten region", n_jobs, n_hits,
             n_inj, n_inj_hit, n_reuse);
    if (CACHED && (n_hits == 0 || n_inj_hit == 0)) begin
      errs++;
      $display("ERROR the run took no record or no injected word from the cache");
    end
    if (n_inj == 0) begin
      errs++;
      $display("ERROR no injection applied");
    end
    if (errs != 0) $display("RESULT: FAIL (%0d errors)", errs);
    else $display("RESULT: PASS");
    $finish;
  end

  initial begin
    #4000000;
    $display("RESULT: FAIL watchdog");
    $finish;
  end

endmodule
