// ri_tb_vpp_pool: unit bench of the post-processor's pooling reader (ri_vpp_pool). A
// read-port model takes a read into its port register when it is free, accepts it after
// a random wait (or at once, +IDEAL) and answers SPM_RD_LAT cycles after acceptance from
// a random memory image with a random poison bit per 64-bit sub-word; a random consumer
// takes the entries. Random pool jobs (INT8 or BF16; maximum, average with padding or
// global average; one to NUM_LANES pixels, with one and two pixels drawn often so that
// BF16 sums interleave blocks; channel offsets and pitches that straddle words) are
// checked entry by entry against the numerics chapter's pooling rules computed in the
// bench: INT32 sums and signed maxima, BF16 sums as binary32 additions in window raster
// order from +0.0 (the floating-point bench's C reference for fadd and bf2f), BF16
// maxima by value (NaN sticky, +0 above -0), and each value's poison (any element read
// from a poisoned sub-word). A BF16 global average of 64 channels with the ideal port
// must take at most 1.15 cycles per window position and block (fails above). Ends with
// RESULT.
module ri_tb_vpp_pool;
  import ri_cfg_pkg::*;
  import ri_pkg::*;

  import "DPI-C" function int unsigned ri_ref_fadd(input int unsigned a, input int unsigned b);
  import "DPI-C" function int unsigned ri_ref_bf2f(input shortint unsigned x);

  localparam cfg_t CFG = `ifdef RI_CONFIG_SENSOR CFG_SENSOR `else CFG_VISION `endif;
  localparam int unsigned L = CFG.NUM_LANES;
  localparam int unsigned R = ACC_ROWS;
  localparam int unsigned WB = CFG.WORD_BITS;
  localparam int unsigned NBY = WB / 8;
  localparam int unsigned NSUB = WB / SUB_BITS;
  localparam int unsigned WA = spm_waddr_w(CFG);
  localparam int unsigned LB = $clog2(NBY);
  localparam int unsigned TAG_W = clog2(NBY) + 10;
  localparam int unsigned E = acc_entries(CFG);
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic                              flush = 1'b0;
  layer_t                            lay;
  logic                              start = 1'b0;
  vpp_job_t                          job;
  logic                              ent_valid;
  logic                              ent_ready = 1'b0;
  logic       [R-1:0][L-1:0][31:0]   ent_data;
  logic       [R-1:0][L-1:0]         ent_poison;
  logic                              rd_valid;
  logic                              rd_ready;
  logic       [  WA-1:0]             rd_addr;
  logic       [TAG_W-1:0]            rd_tag;
  logic                              acc;
  logic       [TAG_W-1:0]            acc_tag;
  logic       [  WB-1:0]             rsp_data;
  logic       [NSUB-1:0]             rsp_poison;
  logic                              rsp_mine;
  logic                              idle;

  ri_vpp_pool #(
      .CFG(CFG)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (flush),
      .i_layer        (lay),
      .i_start        (start),
      .i_job          (job),
      .o_ent_valid    (ent_valid),
      .i_ent_ready    (ent_ready),
      .o_ent_data     (ent_data),
      .o_ent_poison   (ent_poison),
      .o_rd_valid     (rd_valid),
      .i_rd_ready     (rd_ready),
      .o_rd_addr      (rd_addr),
      .o_rd_tag       (rd_tag),
      .i_acc          (acc),
      .i_acc_tag      (acc_tag),
      .i_rd_rsp_data  (rsp_data),
      .i_rd_rsp_poison(rsp_poison),
      .o_rsp_mine     (rsp_mine),
      .o_idle         (idle)
  );

  always #1 clk = !clk;

  // ---------------------------------------------------------------- memory image
  logic [WB-1:0] mem_d[logic [WA-1:0]];
  logic [NSUB-1:0] mem_p[logic [WA-1:0]];
  bit bf_mode = 0;  // BF16 elements mostly normal values near 1
  int pois_pct = 2;

  function automatic logic [15:0] gen_bf16();
    int k = $urandom_range(63);
    logic [15:0] v;
    v = {1'($urandom), 8'($urandom_range(134, 120)), 7'($urandom)};
    if (k == 0) v = 16'h0000;
    if (k == 1) v = 16'h8000;
    if (k == 2) v = {1'($urandom), 8'h00, 7'($urandom_range(127, 1))};  // subnormal
    if (k == 3) v = {1'($urandom), 8'hFF, 7'h00};  // infinity
    if (k == 4) v = {1'($urandom), 8'hFF, 7'($urandom_range(127, 1))};  // NaN
    return v;
  endfunction

  function automatic void gen_word(logic [WA-1:0] a);
    logic [WB-1:0] d;
    logic [NSUB-1:0] p;
    for (int k = 0; k < WB / 16; k++) d[16*k+:16] = bf_mode ? gen_bf16() : 16'($urandom);
    for (int j = 0; j < NSUB; j++) p[j] = ($urandom_range(99) < pois_pct);
    mem_d[a] = d;
    mem_p[a] = p;
  endfunction

  function automatic logic [7:0] mem_byte(int unsigned addr, output bit pois);
    logic [WA-1:0] a = WA'(addr >> LB);
    int unsigned o = addr % NBY;
    if (!mem_d.exists(a)) gen_word(a);
    pois = mem_p[a][o/8];
    return mem_d[a][8*o+:8];
  endfunction

  // ---------------------------------------------------------------- read port model
  logic                 preg_v = 1'b0;  // a read waits in the port register
  logic [WA-1:0]        preg_a;
  logic [TAG_W-1:0]     preg_t;
  logic                 acc_now;
  bit                   ideal = 0;
  logic                 lat_v[SPM_RD_LAT];
  logic [WB-1:0]        lat_d[SPM_RD_LAT];
  logic [NSUB-1:0]      lat_p[SPM_RD_LAT];
  bit                   rnd_acc;

  always @(negedge clk) rnd_acc = ideal || ($urandom_range(3) != 0);
  assign acc_now  = preg_v && rnd_acc;
  assign rd_ready = !preg_v || acc_now;
  assign acc      = acc_now;
  assign acc_tag  = preg_t;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preg_v <= 1'b0;
    end else if (rd_valid && rd_ready) begin
      preg_v <= 1'b1;
      preg_a <= rd_addr;
      preg_t <= rd_tag;
    end else if (acc_now) begin
      preg_v <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    bit pb;
    lat_v[0] <= acc_now;
    if (acc_now) begin
      if (!mem_d.exists(preg_a)) gen_word(preg_a);
      lat_d[0] <= mem_d[preg_a];
      lat_p[0] <= mem_p[preg_a];
    end else begin
      lat_d[0] <= 'x;
      lat_p[0] <= 'x;
    end
    for (int k = 1; k < SPM_RD_LAT; k++) begin
      lat_v[k] <= lat_v[k-1];
      lat_d[k] <= lat_d[k-1];
      lat_p[k] <= lat_p[k-1];
    end
  end

  assign rsp_data   = lat_d[SPM_RD_LAT-1];
  assign rsp_poison = lat_p[SPM_RD_LAT-1];

  int errs = 0;
  int n_vals = 0;
  int n_ilv = 0;  // jobs whose BF16 sums interleave blocks

  always @(posedge clk) begin
    if (rst_n && rsp_mine !== lat_v[SPM_RD_LAT-1]) begin
      errs++;
      $display("ERROR [%0t] o_rsp_mine %b with response valid %b", $time, rsp_mine,
               lat_v[SPM_RD_LAT-1]);
    end
  end

  // ---------------------------------------------------------------- reference
  function automatic bit is_nan16(logic [15:0] x);
    return (x[14:7] == 8'hFF) && (x[6:0] != 0);
  endfunction

  // a above b by value, +0 above -0 (both already flushed, neither NaN)
  function automatic bit bf_above(logic [31:0] a, logic [31:0] b);
    if (a[31] != b[31]) return b[31];  // the non-negative one (+0 above -0)
    if (!a[31]) return a[30:0] > b[30:0];
    return a[30:0] < b[30:0];
  endfunction

  function automatic void ref_value(int p, int ch, output logic [31:0] v, output bit pois);
    int oy;
    int ox;
    int y0;
    int x0;
    int wh;
    int ww;
    int esz = lay.dtype ? 2 : 1;
    bit seen = 0;
    bit nan = 0;
    logic [31:0] s = 32'h0;
    pois = 0;
    oy = job.oy0 + (job.ox0 + p) / lay.out_w;
    ox = (job.ox0 + p) % lay.out_w;
    if (lay.mode == POOL_GAVG) begin
      y0 = 0;
      x0 = 0;
      wh = lay.in_h;
      ww = lay.in_w;
    end else begin
      y0 = oy * lay.stride - lay.pad_top;
      x0 = ox * lay.stride - lay.pad_left;
      wh = lay.kh;
      ww = lay.kw;
    end
    for (int ky = 0; ky < wh; ky++) begin
      for (int kx = 0; kx < ww; kx++) begin
        int iy = y0 + ky;
        int ix = x0 + kx;
        bit in_pl = (iy >= 0) && (ix >= 0) && (iy < lay.in_h) && (ix < lay.in_w);
        logic [15:0] e = lay.pad_value;
        if (in_pl) begin
          int unsigned a = lay.in_base + iy * lay.in_row_pitch + ix * lay.in_pix_pitch + ch * esz;
          bit p0;
          bit p1 = 0;
          e[7:0] = mem_byte(a, p0);
          if (esz == 2) e[15:8] = mem_byte(a + 1, p1);
          pois = pois || p0 || p1;
        end
        if (lay.mode == POOL_MAX) begin
          if (!in_pl) continue;
          if (!lay.dtype) begin
            if (!seen || $signed(e[7:0]) > $signed(s)) s = {{24{e[7]}}, e[7:0]};
          end else if (is_nan16(e)) begin
            nan = 1;
          end else begin
            logic [31:0] f = ri_ref_bf2f(e);
            if (!seen || bf_above(f, s)) s = f;
          end
          seen = 1;
        end else if (!lay.dtype) begin
          s = s + {{24{e[7]}}, e[7:0]};
        end else begin
          s = ri_ref_fadd(s, ri_ref_bf2f(e));
        end
      end
    end
    v = nan ? QNAN : s;
  endfunction

  // ---------------------------------------------------------------- one job
  task automatic run_job(output int cycles);
    int ne = 0;
    int t0;
    int waitc = 0;
    @(negedge clk);
    start = 1'b1;
    t0 = $time;
    @(negedge clk);
    start = 1'b0;
    while (ne < job.nent) begin
      ent_ready = ideal || ($urandom_range(3) != 0);
      @(posedge clk);
      if (ent_valid && ent_ready) begin
        for (int r = 0; r < R; r++) begin
          for (int p = 0; p < job.npix; p++) begin
            logic [31:0] v;
            bit pv;
            ref_value(p, job.ch0 + 4 * ne + r, v, pv);
            n_vals++;
            if (ent_data[r][p] !== v || ent_poison[r][p] !== pv) begin
              errs++;
              if (errs < 20)
                $display("ERROR entry %0d row %0d pixel %0d: %h poison %b, expected %h poison %b",
                         ne, r, p, ent_data[r][p], ent_poison[r][p], v, pv);
            end
          end
        end
        ne++;
      end
      @(negedge clk);
      if (++waitc > 2000000) begin
        errs++;
        $display("ERROR job does not finish (%0d of %0d entries)", ne, job.nent);
        break;
      end
    end
    cycles = ($time - t0) / 2;
    ent_ready = 1'b0;
    waitc = 0;
    while (!idle && waitc++ < 1000) @(negedge clk);
    if (!idle) begin
      errs++;
      $display("ERROR reader not idle after the job");
    end
  endtask

  // A random pool layer and job; returns 1 for a BF16 sum that interleaves blocks.
  function automatic bit rand_job(int kind);
    int esz;
    int nent;
    int ch_used;
    lay = '0;
    lay.is_pool = 1'b1;
    lay.dtype = 1'($urandom_range(1));
    lay.mode = 2'(kind);
    esz = lay.dtype ? 2 : 1;
    bf_mode = lay.dtype && ($urandom_range(3) != 0);
    lay.in_h = 16'($urandom_range(6, 1));
    lay.in_w = 16'($urandom_range(6, 1));
    lay.pad_value = lay.dtype ? gen_bf16() : 16'($urandom_range(255));
    if (kind == POOL_GAVG) begin
      lay.out_w = 16'd1;
      job.npix = 5'd1;
      job.oy0 = '0;
      job.ox0 = '0;
    end else begin
      lay.kh = 3'($urandom_range(3, 1));
      lay.kw = 3'($urandom_range(3, 1));
      lay.stride = 2'($urandom_range(2, 1));
      lay.pad_top = 3'($urandom_range(1));
      lay.pad_left = 3'($urandom_range(1));
      lay.out_w = 16'($urandom_range(5, 1));
      job.oy0 = 16'($urandom_range(3));
      job.ox0 = 16'($urandom_range(lay.out_w - 1));
      case ($urandom_range(3))
        0: job.npix = 5'd1;
        1: job.npix = 5'd2;
        default: job.npix = 5'($urandom_range(L, 1));
      endcase
    end
    nent = $urandom_range((E < 24) ? E : 24, 1);
    job.nent = 8'(nent);
    job.ch0 = 16'($urandom_range(7));
    ch_used = job.ch0 + 4 * nent;
    lay.in_pix_pitch = 16'(ch_used * esz + esz * $urandom_range(5));
    lay.in_row_pitch = SPM_AW'(lay.in_pix_pitch * lay.in_w + esz * $urandom_range(3));
    lay.in_base = SPM_AW'(esz * $urandom_range(4000));
    job.pool = 1'b1;
    job.bank = 1'b0;
    job.out_base = '0;
    return lay.dtype && kind != POOL_MAX && job.npix < 3;
  endfunction

  initial begin
    int seed;
    int njobs;
    int cyc;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("JOBS=%d", njobs)) njobs = 150;
    void'($urandom(seed));
    lay = '0;
    job = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int j = 0; j < njobs; j++) begin
      mem_d.delete();
      mem_p.delete();
      if (rand_job($urandom_range(2))) n_ilv++;
      ideal = ($urandom_range(4) == 0);
      repeat (2) @(negedge clk);  // the layer is loaded before the job starts
      run_job(cyc);
    end
    // Throughput: BF16 global average of 64 channels (16 entries) of an 8 x 8 plane, ideal
    // port and consumer, no poison.
    begin
      int nblk;
      int bound;
      mem_d.delete();
      mem_p.delete();
      void'(rand_job(POOL_GAVG));
      lay.dtype = DT_BF16;
      lay.in_h = 16'd8;
      lay.in_w = 16'd8;
      job.ch0 = '0;
      job.nent = 8'd16;
      lay.in_pix_pitch = 16'd128;
      lay.in_row_pitch = SPM_AW'(128 * 8);
      lay.in_base = '0;
      bf_mode = 1;
      pois_pct = 0;
      ideal = 1;
      repeat (2) @(negedge clk);
      run_job(cyc);
      nblk = 64 / (NBY / 2);
      // slots: 64 positions x blocks; per group of up to L blocks, at least 3 per position
      bound = int'(1.15 * 64.0 * nblk) + 2 * L + 40;
      $display("perf: BF16 global average 8 x 8 x 64: %0d cycles from start to last %s",
               cyc, $sformatf("entry, %0d blocks, bound %0d", nblk, bound));
      if (cyc > bound) begin
        errs++;
        $display("ERROR BF16 global average took %0d cycles, above %0d", cyc, bound);
      end
    end
    $display("%0d jobs, %0d values compared, %0d interleaving BF16 jobs, %0d errors", njobs + 1,
             n_vals, n_ilv, errs);
    if (n_ilv == 0) begin
      errs++;
      $display("ERROR no job interleaved BF16 blocks");
    end
    if (errs == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule
