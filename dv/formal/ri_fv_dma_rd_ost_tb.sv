// ri_fv_dma_rd_ost_tb: simulation driver of the outstanding-read proof harness
// (ri_fv_dma_rd_ost). A small AXI subordinate model keeps, per read ID, the accepted
// bursts in order and answers them after a random latency with LEN+1 beats, interleaving
// IDs at random; ARREADY and the fetch client's RREADY are random; the fetch client holds
// its request until accepted, the load channels withdraw requests at random (abort). One
// reset under traffic. The run fails on any SVA failure, when the per-ID and total limits
// were not reached often enough, or on the cycle watchdog. The runner's RI_CONFIG_SENSOR
// define selects Sensor-hub. +SEED=n seeds the generator. Last line: RESULT: PASS or FAIL.
module ri_fv_dma_rd_ost_tb;
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;

`ifdef RI_CONFIG_SENSOR
  localparam int unsigned CONFIG = CONFIG_SENSOR;
`else
  localparam int unsigned CONFIG = CONFIG_VISION;
`endif
  localparam cfg_t CFG = cfg_select(CONFIG);
  localparam int unsigned WB = CFG.WORD_BITS;
  localparam int unsigned NSUB = WB / SUB_BITS;
  localparam int unsigned NBY = WB / 8;
  localparam int unsigned NRD = 3;
  localparam int unsigned CNTW = $clog2(CFG.AXI_MAX_RD + 1);
  localparam logic [AXI_IDW-1:0] RD_ID[NRD] = '{AXI_ID_FETCH, AXI_ID_LOAD0, AXI_ID_LOAD1};
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned WATCHDOG = 50000;

  logic clk;
  logic rst_n;
  csr_t csr;
  logic fetch_ar_valid;
  logic [AXI_AW-1:0] fetch_ar_addr;
  logic [AXI_LENW-1:0] fetch_ar_len;
  logic fetch_r_ready;
  logic [1:0] ld_ar_valid;
  logic [AXI_AW-1:0] ld_ar_addr0;
  logic [AXI_AW-1:0] ld_ar_addr1;
  logic [BLENW-1:0] ld_ar_len0;
  logic [BLENW-1:0] ld_ar_len1;
  logic axi_arready;
  logic axi_rvalid;
  logic [AXI_IDW-1:0] axi_rid;
  logic [WB-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic [NSUB-1:0] axi_rpoison;
  logic [NRD-1:0][CNTW-1:0] rd_cnt;
  logic axi_arvalid;
  logic [AXI_IDW-1:0] axi_arid;
  int unsigned lens[NRD][$];  // accepted bursts per ID: LEN
  int unsigned beat[NRD];  // beats sent of the oldest burst
  int unsigned ready_at[NRD];  // cycle its first beat may go
  int unsigned cyc;
  int unsigned n_id_full;
  int unsigned n_tot_full;
  int unsigned n_done;
  int unsigned seed;

  ri_fv_dma_rd_ost #(
      .CONFIG(CONFIG)
  ) u_fv (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_csr           (csr),
      .i_fetch_ar_valid(fetch_ar_valid),
      .i_fetch_ar_addr (fetch_ar_addr),
      .i_fetch_ar_len  (fetch_ar_len),
      .i_fetch_r_ready (fetch_r_ready),
      .i_ld_ar_valid   (ld_ar_valid),
      .i_ld_ar_addr0   (ld_ar_addr0),
      .i_ld_ar_addr1   (ld_ar_addr1),
      .i_ld_ar_len0    (ld_ar_len0),
      .i_ld_ar_len1    (ld_ar_len1),
      .i_axi_arready   (axi_arready),
      .i_axi_rvalid    (axi_rvalid),
      .i_axi_rid       (axi_rid),
      .i_axi_rdata     (axi_rdata),
      .i_axi_rresp     (axi_rresp),
      .i_axi_rlast     (axi_rlast),
      .i_axi_rpoison   (axi_rpoison),
      .o_rd_cnt        (rd_cnt),
      .o_axi_arvalid   (axi_arvalid),
      .o_axi_arid      (axi_arid)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Edge: record AR handshakes and R beats of the cycle that ends.
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!rst_n) begin
      for (int unsigned i = 0; i < NRD; i++) begin
        lens[i].delete();
        beat[i] = 0;
      end
    end else begin
      for (int unsigned i = 0; i < NRD; i++) begin
        if (axi_arvalid && axi_arready && axi_arid == RD_ID[i]) begin
          lens[i].push_back(32'(u_fv.u_rd.ar_len_r));
          if (lens[i].size() == 1) ready_at[i] = cyc + $urandom_range(30, 2);
        end
        if (axi_rvalid && axi_rid == RD_ID[i]) begin
          if (axi_rlast) begin
            void'(lens[i].pop_front());
            beat[i]     = 0;
            ready_at[i] = cyc + $urandom_range(20, 1);
            n_done <= n_done + 1;
          end else begin
            beat[i] = beat[i] + 1;
          end
        end
        if (32'(rd_cnt[i]) == CFG.AXI_MAX_RD / 2 &&
            (i == 0 ? fetch_ar_valid : ld_ar_valid[i-1])) begin
          n_id_full <= n_id_full + 1;
        end
      end
      if (32'(rd_cnt[0]) + 32'(rd_cnt[1]) + 32'(rd_cnt[2]) == CFG.AXI_MAX_RD) begin
        n_tot_full <= n_tot_full + 1;
      end
    end
  end

  task automatic drive();
    int unsigned cand [$];
    int unsigned pick;
    // fetch client: hold until accepted (the harness registers the wait at the edge)
    if (!u_fv.fetch_wait_q) begin
      fetch_ar_valid      = ($urandom_range(2) == 0);
      // a burst that does not cross a 4 KiB boundary
      fetch_ar_len        = AXI_LENW'($urandom_range(MAX_BURST - 1));
      fetch_ar_addr       = AXI_AW'({$urandom(), $urandom()});
      fetch_ar_addr[11:0] = 12'($urandom_range(4096 / NBY - 32'(fetch_ar_len) - 1) * NBY);
    end
    fetch_r_ready = ($urandom_range(3) != 0);
    ld_ar_valid   = 2'($urandom());
    ld_ar_addr0   = AXI_AW'({$urandom(), $urandom()});
    ld_ar_addr1   = AXI_AW'({$urandom(), $urandom()});
    ld_ar_len0    = BLENW'($urandom());
    ld_ar_len1    = BLENW'($urandom());
    axi_arready   = ($urandom_range(3) != 0);
    csr.inj_arm   = ($urandom_range(99) == 0);
    // subordinate: one beat of a random ID whose oldest burst is due
    axi_rvalid    = 1'b0;
    axi_rlast     = 1'b0;
    axi_rid       = AXI_IDW'($urandom());
    for (int unsigned i = 0; i < NRD; i++) begin
      if (lens[i].size() != 0 && cyc >= ready_at[i]) cand.push_back(i);
    end
    if (cand.size() != 0 && $urandom_range(4) != 0) begin
      pick       = cand[$urandom_range(cand.size()-1)];
      axi_rvalid = 1'b1;
      axi_rid    = RD_ID[pick];
      axi_rlast  = (beat[pick] == lens[pick][0]);
    end
    axi_rdata = WB'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    axi_rresp = 2'($urandom());
    axi_rpoison = NSUB'($urandom());
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cyc            = 0;
    n_id_full      = 0;
    n_tot_full     = 0;
    n_done         = 0;
    csr            = '0;
    csr.inj_target = INJ_RDATA;
    rst_n          = 1'b0;
    fetch_ar_valid = 1'b0;
    fetch_ar_addr  = '0;
    fetch_ar_len   = '0;
    fetch_r_ready  = 1'b1;
    ld_ar_valid    = '0;
    ld_ar_addr0    = '0;
    ld_ar_addr1    = '0;
    ld_ar_len0     = '0;
    ld_ar_len1     = '0;
    axi_arready    = 1'b0;
    axi_rvalid     = 1'b0;
    axi_rid        = '0;
    axi_rdata      = '0;
    axi_rresp      = '0;
    axi_rlast      = 1'b0;
    axi_rpoison    = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (cyc < CYCLES) begin
      @(negedge clk);
      rst_n = !(cyc >= CYCLES / 2 && cyc < CYCLES / 2 + 3);
      if (!rst_n) begin
        fetch_ar_valid = 1'b0;
        axi_rvalid     = 1'b0;
      end else begin
        drive();
      end
    end
    @(negedge clk);
    if (u_fv.sva_fails != 0) begin
      $display("RESULT: FAIL %0d SVA failures", u_fv.sva_fails);
    end else if (n_id_full < 100 || n_tot_full < 100 || n_done < 500) begin
      $display("RESULT: FAIL stimulus too weak: %0d at ID limit, %0d at total, %0d bursts",
               n_id_full, n_tot_full, n_done);
    end else begin
      $display("bursts %0d, cycles with a request at its ID limit %0d, at the total %0d", n_done,
               n_id_full, n_tot_full);
      $display("RESULT: PASS");
    end
    $finish;
  end

  initial begin
    wait (cyc >= WATCHDOG);
    $display("RESULT: FAIL watchdog: %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
