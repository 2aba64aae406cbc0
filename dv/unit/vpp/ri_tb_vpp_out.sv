// ri_tb_vpp_out: unit bench of the post-processor (ri_vpp_top) output path through its
// ports (interfaces chapter: layer, jobs, bank hand-over, drain with ACC_DRAIN_LAT, the
// VPP_RD and VPP_WR scratchpad ports), written from the numerics chapter (Output path,
// PWL table, FP8 output) and the formats chapter (per-channel parameters, FP8 layers).
// Expected values come from the reference model's output-path functions (ri_outpath,
// ri_fp, ri_fp8), never from the unit. Per command: a random layer (output channels,
// pixels, pitches with gaps, activation none / ReLU / clipped ReLU / PWL table, residual),
// parameter records and table in a scratchpad image, residual elements of the output
// format, accumulator values (INT32 for INT8 operands, binary32 for binary32
// accumulators: moderate values, values that saturate or overflow the output, tiny
// values, zeros, infinities and NaNs) returned on the drain port for each job (one per
// pixel group and pass of 4*E channels, banks alternating, a bank full until released).
// A scratchpad model answers reads SPM_RD_LAT cycles after acceptance and takes writes,
// both with random ready. After the last job every output byte is compared with the
// expected element, bytes between pixels and rows must be unwritten, and no write may
// carry poison (nothing read is poisoned). Plusargs: +OUT=int8|bf16|e4m3|e5m2s|e5m2i|fp8
// (fp8: the three FP8 modes in turn), +ACC=int|fp (INT32 or binary32 accumulators),
// +CMDS=<n>, +SEED=<n>. FP8 outputs take the BF16-output record and table. Ends with
// RESULT.
module ri_tb_vpp_out;
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_model_pkg::*;
  import ri_env_pkg::*;

  localparam cfg_t CFG = `ifdef RI_CONFIG_SENSOR CFG_SENSOR `else CFG_VISION `endif;
  localparam int unsigned L = CFG.NUM_LANES;
  localparam int unsigned WB = CFG.WORD_BITS;
  localparam int unsigned NBY = WB / 8;
  localparam int unsigned NSUB = WB / SUB_BITS;
  localparam int unsigned WA = spm_waddr_w(CFG);
  localparam int unsigned LB = $clog2(NBY);
  localparam int unsigned E = acc_entries(CFG);
  localparam int unsigned EW = $clog2(E);
  localparam int unsigned SPM_N = 65536;  // bytes of the image the bench uses

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  layer_t                               lay;
  logic                                 job_valid = 1'b0;
  logic                                 job_ready;
  vpp_job_t                             job;
  logic                                 job_done;
  logic     [         1:0]              bank_full = '0;
  logic                                 bank_release;
  logic                                 bank_release_id;
  logic                                 drain_valid;
  logic                                 drain_bank;
  logic     [      EW-1:0]              drain_entry;
  logic                                 drain_rsp_valid = 1'b0;
  logic     [ACC_ROWS-1:0][L-1:0][31:0] drain_data;
  logic     [ACC_ROWS-1:0][L-1:0]       drain_poison;
  logic                                 rd_valid;
  logic                                 rd_ready = 1'b0;
  logic     [      WA-1:0]              rd_addr;
  logic                                 rsp_valid = 1'b0;
  logic     [      WB-1:0]              rsp_data;
  logic     [    NSUB-1:0]              rsp_poison;
  logic                                 wr_valid;
  logic                                 wr_ready = 1'b0;
  logic     [      WA-1:0]              wr_addr;
  logic     [      WB-1:0]              wr_data;
  logic     [     NBY-1:0]              wr_strb;
  logic     [    NSUB-1:0]              wr_poison;
  logic     [         7:0]              poison_cnt;
  logic                                 idle;
  err_evt_t                             err;
  logic                                 inj_done;

  ri_vpp_top #(
      .CFG(CFG)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_layer          (lay),
      .i_job_valid      (job_valid),
      .o_job_ready      (job_ready),
      .i_job            (job),
      .o_job_done       (job_done),
      .i_bank_full      (bank_full),
      .o_bank_release   (bank_release),
      .o_bank_release_id(bank_release_id),
      .o_drain_valid    (drain_valid),
      .o_drain_bank     (drain_bank),
      .o_drain_entry    (drain_entry),
      .i_drain_valid    (drain_rsp_valid),
      .i_drain_data     (drain_data),
      .i_drain_poison   (drain_poison),
      .o_rd_valid       (rd_valid),
      .i_rd_ready       (rd_ready),
      .o_rd_addr        (rd_addr),
      .i_rd_rsp_valid   (rsp_valid),
      .i_rd_rsp_data    (rsp_data),
      .i_rd_rsp_poison  (rsp_poison),
      .o_wr_valid       (wr_valid),
      .i_wr_ready       (wr_ready),
      .o_wr_addr        (wr_addr),
      .o_wr_data        (wr_data),
      .o_wr_strb        (wr_strb),
      .o_wr_poison      (wr_poison),
      .o_poison_cnt     (poison_cnt),
      .i_flush          (1'b0),
      .o_idle           (idle),
      .o_err            (err),
      .i_csr            ('0),
      .i_test_en        (1'b0),
      .o_inj_done       (inj_done)
  );

  always #1 clk = !clk;

  // ---------------------------------------------------------------- state
  byte unsigned mem[];        // scratchpad image: records, table, residual, outputs
  bit           written[];
  int           errors = 0;
  string        first_error = "";
  longint       cyc = 0;
  int unsigned  n_out = 0;
  int unsigned  n_rd = 0;
  int unsigned  n_wr = 0;
  int unsigned  n_drain = 0;
  int unsigned  n_cls[int];   // output classes seen (8*format + ri_fp8::fclass)
  ri_layer      ml;           // the command as the model sees it
  int           acc[];        // accumulator value of channel m, pixel p: acc[m*np + p]
  int           np;

  task automatic fail(input string msg);
    errors++;
    if (first_error == "") first_error = msg;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // ---------------------------------------------------------------- port models
  longint rsp_due[$];
  logic [WA-1:0] rsp_a[$];
  longint drn_due[$];
  int unsigned drn_b[$];
  int unsigned drn_e[$];
  vpp_job_t cur_job;
  int unsigned job_q0;

  function automatic logic [WB-1:0] mem_word(input logic [WA-1:0] a);
    logic [WB-1:0] d;
    for (int i = 0; i < NBY; i++) begin
      int k;
      k = (int'(a) * NBY + i) % SPM_N;
      d[8*i+:8] = mem[k];
    end
    return d;
  endfunction

  // drain data of (bank, entry) for the job in flight: row r lane p is channel
  // ch0 + 4e + r of the group's pixel p
  function automatic void drain_word(input int unsigned e,
                                     output logic [ACC_ROWS-1:0][L-1:0][31:0] d);
    int unsigned p0 = int'(cur_job.oy0) * ml.out_w + int'(cur_job.ox0);
    for (int r = 0; r < ACC_ROWS; r++)
      for (int p = 0; p < L; p++) begin
        int m = int'(cur_job.ch0) + 4 * int'(e) + r;
        if (m < ml.out_c && p < int'(cur_job.npix)) d[r][p] = acc[m * np + p0 + p];
        else d[r][p] = $urandom();
      end
  endfunction

  logic [ACC_ROWS-1:0][L-1:0][31:0] dw;
  always @(posedge clk) begin
    cyc <= cyc + 1;
    // read port: random ready, response SPM_RD_LAT cycles after acceptance
    rsp_valid <= 1'b0;
    if (rsp_due.size() != 0 && rsp_due[0] == cyc + 1) begin
      void'(rsp_due.pop_front());
      rsp_valid  <= 1'b1;
      rsp_data   <= mem_word(rsp_a.pop_front());
      rsp_poison <= '0;
    end
    if (rd_valid && rd_ready) begin
      rsp_due.push_back(cyc + SPM_RD_LAT);
      rsp_a.push_back(rd_addr);
      n_rd++;
    end
    rd_ready <= ($urandom_range(99) < 70);
    // write port
    if (wr_valid && wr_ready) begin
      for (int i = 0; i < NBY; i++)
        if (wr_strb[i]) begin
          int a;
          a = int'(wr_addr) * NBY + i;
          if (a < SPM_N) begin
            mem[a] = wr_data[8*i+:8];
            written[a] = 1'b1;
          end
        end
      if (wr_poison != '0) fail($sformatf("write to word %0h with poison %b", wr_addr, wr_poison));
      if (trace) $display("TRACE write word %0h strb %h data %h", wr_addr, wr_strb, wr_data);
      n_wr++;
    end
    wr_ready <= ($urandom_range(99) < 75);
    // drain: response ACC_DRAIN_LAT cycles after the request
    drain_rsp_valid <= 1'b0;
    if (drn_due.size() != 0 && drn_due[0] == cyc + 1) begin
      void'(drn_due.pop_front());
      void'(drn_b.pop_front());
      drain_rsp_valid <= 1'b1;
      drain_word(drn_e.pop_front(), dw);
      drain_data   <= dw;
      drain_poison <= '0;
      n_drain++;
    end
    if (drain_valid) begin
      if (!bank_full[drain_bank]) fail($sformatf("drain of bank %0d, not full", drain_bank));
      drn_due.push_back(cyc + ACC_DRAIN_LAT);
      drn_b.push_back(drain_bank);
      drn_e.push_back(drain_entry);
    end
    if (bank_release) bank_full[bank_release_id] <= 1'b0;
    if (rst_n && err.valid === 1'b1) fail($sformatf("o_err class %0d", err.cls));
    if (trace && (job_valid || job_ready || job_done || drain_valid || rd_valid || wr_valid ||
                  bank_release))
      $display("TRACE %0d job v%0d r%0d d%0d drain %0d rd %0d wr %0d rel %0d full %b", cyc,
               job_valid, job_ready, job_done, drain_valid, rd_valid, wr_valid, bank_release,
               bank_full);
  end
  bit trace = 0;

  // ---------------------------------------------------------------- stimulus
  function automatic bit [31:0] rand_f32(input real mag);
    bit [31:0] v;
    int k = $urandom_range(99);
    v = ri_fp::from_real(mag * ($urandom_range(2000) - 1000) / 500.0);
    if (k < 4) v = {1'($urandom), 31'h0};
    else if (k < 6) v = {1'($urandom), 31'h7F80_0000};
    else if (k < 8) v = {1'($urandom), 8'hFF, 23'($urandom_range(1, 8388607))};
    else if (k < 14) v = ri_fp::from_real(mag * 5000.0 * ($urandom_range(2000) - 1000) / 500.0);
    else if (k < 20) v = ri_fp::from_real(mag * 1.0e-4 * ($urandom_range(2000) - 1000) / 500.0);
    return v;
  endfunction

  // Output kind k: 0 INT8, 1 BF16, 2 E4M3, 3 E5M2 saturating, 4 E5M2 infinity.
  task automatic run_cmd(input int idx, input int k, input bit fpa);
    int out_c = $urandom_range(4 * E + 3, 1);
    int ow = $urandom_range(6, 1);
    int oh = $urandom_range(4, 1);
    int e;
    int br;
    int pa;
    int oa;
    int ra;
    int a;
    byte unsigned par[];
    byte unsigned tbl[];
    ri_pwl_s t;
    ml = new();
    ml.mode = MODE_MATMUL;
    ml.in_h = oh;
    ml.in_w = ow;
    ml.in_c = 4;
    ml.out_h = oh;
    ml.out_w = ow;
    ml.out_c = out_c;
    ml.dtype = DT_INT8;
    ml.fp8 = fpa && ($urandom_range(1) == 1);
    if (fpa && !ml.fp8) ml.dtype = DT_BF16;
    ml.out_fmt = (k == 1);
    ml.out_fp8 = (k >= 2);
    ml.out_e5m2 = (k >= 3);
    ml.e5m2_inf = (k == 4);
    ml.act = $urandom_range(3);
    ml.residual_en = $urandom_range(1);
    e = ml.eout();
    ml.out_pix_pitch = out_c * e + e * $urandom_range(3);
    ml.out_row_pitch = ml.out_pix_pitch * ow + 8 * $urandom_range(2);
    np = oh * ow;
    br = (out_c + 3) / 4;
    // records, table, residual, output region
    pa = 256;
    if (ml.fp_acc() || ml.bf_rec())
      ri_gen_params::gen_fp(out_c, ml.fp_acc(), ml.bf_rec(), 1.0, par);
    else ri_gen_params::gen(out_c, 64, par);
    if (ml.residual_en && !ml.bf_rec()) ri_gen_params::gen_residual(par, out_c);
    if (ml.act == ACT_PWL) begin
      ri_gen_params::gen_pwl(ri_gen_params::pwl_kind_e'($urandom_range(3)), ml.bf_rec(), tbl);
      par = {par, tbl};
    end
    ra = (pa + par.size() + 255) / 256 * 256;
    oa = ra + (oh * ml.out_row_pitch + 255) / 256 * 256;
    if (oa + oh * ml.out_row_pitch > SPM_N) begin
      fail("bench: the command does not fit the image");
      return;
    end
    ml.param_base = pa;
    ml.res_base = ra;
    ml.out_base = oa;
    for (int i = 0; i < SPM_N; i++) begin
      mem[i] = 8'($urandom);
      written[i] = 1'b0;
    end
    foreach (par[i]) mem[pa + i] = par[i];
    for (int i = 0; i < oh * ml.out_row_pitch; i++) begin
      if (ml.out_fp8) mem[ra + i] = ri_gen_wmat::fp8_val(ml.out_e5m2, 10);
      else if (ml.out_fmt && i % 2 == 0) begin
        bit [15:0] v = ri_gen_wmat::bf_val(5);
        mem[ra + i] = v[7:0];
        mem[ra + i + 1] = v[15:8];
      end
    end
    for (int i = 0; i < oh * ml.out_row_pitch; i++) mem[oa + i] = 8'hA5;
    acc = new[out_c * np];
    foreach (acc[i]) acc[i] = ml.fp_acc() ? int'(rand_f32(1.0)) :
                              (($urandom_range(9) == 0) ? int'($urandom) :
                               int'($urandom_range(400000)) - 200000);
    // expected outputs from the model's output path
    for (int i = 0; i < 64; i++) begin
      t.bp[i] = ri_bbcsr::rd16(mem, pa + 16 * out_c + 8 * i);
      t.slope[i] = ri_bbcsr::rd16(mem, pa + 16 * out_c + 8 * i + 2);
      t.off[i] = ri_bbcsr::rd16(mem, pa + 16 * out_c + 8 * i + 4);
      t.pois[i] = 0;
    end
    // the layer
    lay = '0;
    lay.mode = 2'(ml.mode);
    lay.dtype = ml.dtype;
    lay.out_fmt = ml.out_fmt;
    lay.act = 2'(ml.act);
    lay.residual_en = ml.residual_en;
    lay.kh = 3'd1;
    lay.kw = 3'd1;
    lay.stride = 2'd1;
    lay.dil = 4'd1;
    lay.in_h = 16'(oh);
    lay.in_w = 16'(ow);
    lay.in_c = 16'd4;
    lay.cp = 16'd4;
    lay.in_pix_pitch = 16'd4;
    lay.in_row_pitch = SPM_AW'(4 * ow);
    lay.out_base = SPM_AW'(oa);
    lay.out_h = 16'(oh);
    lay.out_w = 16'(ow);
    lay.out_c = 16'(out_c);
    lay.out_pix_pitch = 16'(ml.out_pix_pitch);
    lay.out_row_pitch = SPM_AW'(ml.out_row_pitch);
    lay.br_total = 16'(br);
    lay.kc_total = 16'd1;
    lay.param_base = SPM_AW'(pa);
    lay.res_base = SPM_AW'(ra);
    lay.ks_cols = 5'(CFG.WIN_CH / 4);
    lay.fp_acc = ml.fp_acc();
    lay.fp8 = ml.fp8;
    lay.out_fp8 = ml.out_fp8;
    lay.out_e5m2 = ml.out_e5m2;
    lay.e5m2_inf = ml.e5m2_inf;
    @(posedge clk);
    // jobs: passes of E entries, pixel groups of L pixels, banks alternating
    for (int q = 0; q * E < br; q++)
      for (int g = 0; g * L < np; g++) begin
        vpp_job_t j;
        int p0 = g * L;
        int b = job_q0 % 2;
        j = '0;
        j.out_base = SPM_AW'(oa);
        j.bank = b;
        j.oy0 = 16'(p0 / ow);
        j.ox0 = 16'(p0 % ow);
        j.npix = 5'((np - p0 < L) ? np - p0 : L);
        j.nent = 8'((br - q * E < E) ? br - q * E : E);
        j.ch0 = 16'(4 * E * q);
        while (bank_full[b]) @(posedge clk);
        bank_full[b] <= 1'b1;
        cur_job = j;
        job <= j;
        job_valid <= 1'b1;
        @(posedge clk);
        while (!job_ready) @(posedge clk);
        job_valid <= 1'b0;
        while (!job_done) @(posedge clk);
        job_q0++;
      end
    repeat (20) @(posedge clk);
    check_cmd(idx, t);
  endtask

  task automatic check_cmd(input int idx, input ri_pwl_s t);
    int nbad = 0;
    int e = ml.eout();
    for (int m = 0; m < ml.out_c; m++) begin
      longint pa = ml.param_base + 16 * m;
      int bias = ri_bbcsr::rd32(mem, pa);
      int mult = ri_bbcsr::rd32(mem, pa + 4);
      int shift = mem[pa + 8] & 8'h3F;
      byte zp = byte'(mem[pa + 9]);
      byte clo = byte'(mem[pa + 10]);
      byte chi = byte'(mem[pa + 11]);
      int res_mult = ri_bbcsr::rd16(mem, pa + 12);
      int res_shift = mem[pa + 14] & 8'h1F;
      byte res_zp = byte'(mem[pa + 15]);
      bit [15:0] blo = ri_bbcsr::rd16(mem, pa + 8);
      bit [15:0] bhi = ri_bbcsr::rd16(mem, pa + 10);
      for (int p = 0; p < np; p++) begin
        longint off = longint'(p / ml.out_w) * ml.out_row_pitch +
                      longint'(p % ml.out_w) * ml.out_pix_pitch + m * e;
        bit [15:0] res = 0;
        bit [15:0] y;
        bit [15:0] got;
        int seg;
        res[7:0] = mem[ml.res_base + off];
        if (e == 2) res[15:8] = mem[ml.res_base + off + 1];
        if (ml.out_fp8) begin
          bit [31:0] f = ml.fp_acc() ? ri_fp::fadd(acc[m * np + p], bias) :
                                       ri_fp::i2f(acc[m * np + p] + bias);
          bit [7:0] y8 = ri_outpath::fp8_y(f, mult, ml.residual_en, res[7:0], ml.out_e5m2,
                                           ml.e5m2_inf);
          y8 = ri_outpath::fp8_act(y8, ml.act, blo, bhi, t, ml.out_e5m2, ml.e5m2_inf, seg);
          n_cls[8 * ml.out_e5m2 + ri_fp8::fclass(y8, ml.out_e5m2)]++;
          y = {8'h0, y8};
        end else if (ml.out_fmt) begin
          bit [31:0] f = ml.fp_acc() ? ri_fp::fadd(acc[m * np + p], bias) :
                                       ri_fp::i2f(acc[m * np + p] + bias);
          y = ri_outpath::bf16_y(f, mult, ml.residual_en, res);
          y = ri_outpath::bf16_act(y, ml.act, blo, bhi, t, seg);
        end else begin
          longint q = ml.fp_acc() ? ri_outpath::bf16_q(acc[m * np + p], bias, mult) :
                                    ri_outpath::requant_q(acc[m * np + p], bias, mult, shift);
          longint v = ml.residual_en ? ri_outpath::residual_v(byte'(res[7:0]), res_zp,
                                                                res_mult, res_shift) : 0;
          y = {8'h0, ri_outpath::int8_tail(q, v, zp, clo, chi, ml.act, t, seg)};
        end
        got = {(e == 2) ? mem[ml.out_base + off + 1] : 8'h00, mem[ml.out_base + off]};
        if (!written[ml.out_base + off] || got != y) begin
          nbad++;
          if (nbad <= 5)
            fail($sformatf("command %0d (%s): channel %0d pixel %0d: %h, expected %h%s", idx,
                           ml.sprint(), m, p, got, y,
                           written[ml.out_base + off] ? "" : " (not written)"));
        end
        n_out++;
      end
    end
    // nothing between pixels and rows is written
    for (int p = 0; p < np; p++)
      for (int i = ml.out_c * e; i < ml.out_pix_pitch; i++)
        if (written[ml.out_base + (p / ml.out_w) * ml.out_row_pitch +
                   (p % ml.out_w) * ml.out_pix_pitch + i])
          fail($sformatf("command %0d: byte %0d after pixel %0d written", idx, i, p));
    $display("command %0d: %s, %0d outputs, %0d wrong", idx, ml.sprint(), ml.out_c * np, nbad);
  endtask

  initial begin
    string outs = "fp8";
    string accs = "fp";
    int seed = 1;
    int ncmd = 12;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("OUT=%s", outs));
    void'($value$plusargs("ACC=%s", accs));
    void'($value$plusargs("CMDS=%d", ncmd));
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    job_q0 = 0;
    mem = new[SPM_N];
    written = new[SPM_N];
    lay = '0;
    job = '0;
    drain_data = '0;
    drain_poison = '0;
    rsp_data = '0;
    rsp_poison = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    fork
      begin
        for (int i = 0; i < ncmd; i++) begin
          int k;
          case (outs)
            "int8": k = 0;
            "bf16": k = 1;
            "e4m3": k = 2;
            "e5m2s": k = 3;
            "e5m2i": k = 4;
            default: k = 2 + i % 3;
          endcase
          run_cmd(i, k, accs == "fp");
        end
      end
      begin
        repeat (2000000) @(posedge clk);
        fail("watchdog: 2,000,000 cycles");
      end
    join_any
    if (n_out == 0) fail("no output checked");
    if (outs == "fp8" || outs[0] == "e") begin
      $display("FP8 output classes (8*format + class): %p", n_cls);
      if (!n_cls.exists(ri_fp8::FC_MAX) && !n_cls.exists(8 + ri_fp8::FC_MAX) &&
          !n_cls.exists(8 + ri_fp8::FC_INF))
        fail("no FP8 output saturated or overflowed (bench error)");
      if (!n_cls.exists(ri_fp8::FC_NAN) && !n_cls.exists(8 + ri_fp8::FC_NAN))
        fail("no FP8 NaN output (bench error)");
    end
    $display("%0d outputs checked, %0d reads, %0d writes, %0d drains", n_out, n_rd, n_wr,
             n_drain);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors, first: %s", errors, first_error);
    $finish;
  end
endmodule
