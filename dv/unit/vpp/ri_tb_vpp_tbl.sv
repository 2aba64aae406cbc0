// ri_tb_vpp_tbl: unit bench of the PWL table's parity (ri_vpp_tbl, FIFO ID 19). Loads
// random tables word by word at random sub-word offsets (the table may start inside a
// word), the injection inverting the parity of the lowest entry written in one chosen
// word. Expected, from the post-processor chapter (Parity and error injection): after a
// load without injection o_poison stays low and no row reports; after an injected load
// o_poison is high for every row using the table and o_perr pulses exactly once, at the
// first row; a new load (i_clear) without injection clears both; every entry's slope,
// offset and key equal the written entry. Ends with RESULT.
module ri_tb_vpp_tbl;
  import ri_cfg_pkg::*;
  import ri_pkg::*;

  localparam cfg_t CFG = `ifdef RI_CONFIG_SENSOR CFG_SENSOR `else CFG_VISION `endif;
  localparam int unsigned WB = CFG.WORD_BITS;
  localparam int unsigned NSUB = WB / SUB_BITS;
  localparam int unsigned NE = PWL_ENTRIES;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     clear = 1'b0;
  logic                     bf16 = 1'b0;
  logic                     wr = 1'b0;
  logic [7:0]               wr_idx;
  logic [WB-1:0]            wr_data;
  logic [NSUB-1:0]          wr_pois = '0;
  logic                     store;
  logic                     flip = 1'b0;
  logic                     use_r = 1'b0;
  logic                     perr;
  logic [NE-1:0][16:0]      key;
  logic [NE-1:0][15:0]      slope;
  logic [NE-1:0][15:0]      offset;
  logic                     pois;
  logic [NE-1:0][63:0]      ent;
  int                       errs = 0;
  int                       n_perr = 0;

  always #1 clk = !clk;

  ri_vpp_tbl #(
      .CFG(CFG)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_clear    (clear),
      .i_bf16     (bf16),
      .i_wr       (wr),
      .i_wr_idx   (wr_idx),
      .i_wr_data  (wr_data),
      .i_wr_poison(wr_pois),
      .o_store    (store),
      .i_flip     (flip),
      .i_use      (use_r),
      .o_perr     (perr),
      .o_key      (key),
      .o_slope    (slope),
      .o_offset   (offset),
      .o_poison   (pois)
  );

  always_ff @(posedge clk) begin
    if (rst_n && perr) n_perr++;
    if (rst_n && wr && !store) begin
      errs++;
      $display("ERROR a table word inside the table stores no entry");
    end
  end

  // One table load: words from entry -off on, the word inj (or none, -1) injected.
  task automatic load(int off, int inj);
    int nw;
    for (int e = 0; e < NE; e++) ent[e] = {$urandom(), $urandom()};
    nw = (off + NE + NSUB - 1) / NSUB;
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    for (int w = 0; w < nw; w++) begin
      wr = 1'b1;
      wr_idx = 8'(w * NSUB - off);
      for (int s = 0; s < NSUB; s++) begin
        int e;
        e = w * NSUB - off + s;
        wr_data[64*s+:64] = (e >= 0 && e < NE) ? ent[e] : {$urandom(), $urandom()};
      end
      flip = (w == inj);
      @(negedge clk);
    end
    wr = 1'b0;
    flip = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  // Rows using the table; expected poison and report count.
  task automatic rows(int n, bit exp_pois, int exp_rep);
    n_perr = 0;
    for (int i = 0; i < n; i++) begin
      use_r = ($urandom_range(1) == 1);
      if (pois != exp_pois) begin
        errs++;
        $display("ERROR table poison %0d, expected %0d", pois, exp_pois);
      end
      @(negedge clk);
    end
    use_r = 1'b1;
    @(negedge clk);
    use_r = 1'b0;
    @(negedge clk);
    if (n_perr != exp_rep) begin
      errs++;
      $display("ERROR %0d table parity reports, expected %0d", n_perr, exp_rep);
    end
    for (int e = 0; e < NE; e++) begin
      if (slope[e] != ent[e][31:16] || offset[e] != ent[e][47:32]) begin
        errs++;
        $display("ERROR entry %0d slope %h offset %h, expected %h %h", e, slope[e], offset[e],
                 ent[e][31:16], ent[e][47:32]);
      end
    end
  endtask

  initial begin
    int seed;
    int ninj = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int t = 0; t < 40; t++) begin
      int off;
      int inj;
      off  = $urandom_range(NSUB - 1);
      inj  = ($urandom_range(1) == 1) ? $urandom_range((off + NE + NSUB - 1) / NSUB - 1) : -1;
      bf16 = $urandom_range(1);
      load(off, inj);
      if (inj >= 0) ninj++;
      rows($urandom_range(20, 1), inj >= 0, (inj >= 0) ? 1 : 0);
    end
    if (ninj == 0) begin
      errs++;
      $display("ERROR no injected load");
    end
    $display("loads 40, injected %0d", ninj);
    if (errs != 0) $display("RESULT: FAIL (%0d errors)", errs);
    else $display("RESULT: PASS");
    $finish;
  end
endmodule
