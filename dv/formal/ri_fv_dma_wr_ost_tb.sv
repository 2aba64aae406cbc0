// ri_fv_dma_wr_ost_tb: simulation driver of the outstanding-write proof harness
// (ri_fv_dma_wr_ost). The clients offer AW requests (the completion client holds its
// request until accepted) and W beats with WLAST at the burst's end; a small AXI
// subordinate model counts accepted AW per ID and W bursts, and answers each burst
// with one B of its ID after its last W beat and a random latency, held until BREADY.
// AWREADY, WREADY and the completion client's B ready are random. One reset under
// traffic. The run fails on any SVA failure, when the limits were not reached often
// enough, or on the cycle watchdog. The runner's RI_CONFIG_SENSOR define selects
// Sensor-hub. +SEED=n seeds the generator. Last line: RESULT: PASS or RESULT: FAIL.
module ri_fv_dma_wr_ost_tb;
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
  localparam int unsigned NBY = WB / 8;
  localparam int unsigned NSUB = WB / SUB_BITS;
  localparam int unsigned NWR = 2;
  localparam int unsigned CNTW = $clog2(CFG.AXI_MAX_WR + 1);
  localparam logic [AXI_IDW-1:0] WR_ID[NWR] = '{AXI_ID_CPL, AXI_ID_STORE};
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned WATCHDOG = 50000;

  logic clk;
  logic rst_n;
  logic cpl_aw_valid;
  logic [AXI_AW-1:0] cpl_aw_addr;
  logic [AXI_LENW-1:0] cpl_aw_len;
  logic cpl_w_valid;
  logic [WB-1:0] cpl_w_data;
  logic [NBY-1:0] cpl_w_strb;
  logic cpl_w_last;
  logic cpl_b_ready;
  logic st_aw_valid;
  logic [AXI_AW-1:0] st_aw_addr;
  logic [BLENW-1:0] st_aw_len;
  logic st_w_valid;
  logic [WB-1:0] st_w_data;
  logic [NBY-1:0] st_w_strb;
  logic [NSUB-1:0] st_w_poison;
  logic axi_awready;
  logic axi_wready;
  logic axi_bvalid;
  logic [AXI_IDW-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic [NWR-1:0][CNTW-1:0] wr_cnt;
  logic axi_awvalid;
  logic [AXI_IDW-1:0] axi_awid;
  logic axi_bready;
  int unsigned aw_ids[$];  // AW order: the ID of each burst
  int unsigned due[$];  // bursts with all W beats: ID
  int unsigned due_at[$];  // cycle its B may go
  int unsigned cpl_beat;  // completion client beat within its burst
  int unsigned cpl_len_q[$];  // accepted completion bursts: LEN
  int unsigned n_wlast;  // W bursts complete, AW not yet accepted
  int unsigned mode;  // 0: both clients, 1: store only, 2: completion only
  int unsigned cyc;
  int unsigned n_id_full;
  int unsigned n_tot_full;
  int unsigned n_done;
  int unsigned seed;

  ri_fv_dma_wr_ost #(
      .CONFIG(CONFIG)
  ) u_fv (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cpl_aw_valid(cpl_aw_valid),
      .i_cpl_aw_addr (cpl_aw_addr),
      .i_cpl_aw_len  (cpl_aw_len),
      .i_cpl_w_valid (cpl_w_valid),
      .i_cpl_w_data  (cpl_w_data),
      .i_cpl_w_strb  (cpl_w_strb),
      .i_cpl_w_last  (cpl_w_last),
      .i_cpl_b_ready (cpl_b_ready),
      .i_st_aw_valid (st_aw_valid),
      .i_st_aw_addr  (st_aw_addr),
      .i_st_aw_len   (st_aw_len),
      .i_st_w_valid  (st_w_valid),
      .i_st_w_data   (st_w_data),
      .i_st_w_strb   (st_w_strb),
      .i_st_w_poison (st_w_poison),
      .i_axi_awready (axi_awready),
      .i_axi_wready  (axi_wready),
      .i_axi_bvalid  (axi_bvalid),
      .i_axi_bid     (axi_bid),
      .i_axi_bresp   (axi_bresp),
      .o_wr_cnt      (wr_cnt),
      .o_axi_awvalid (axi_awvalid),
      .o_axi_awid    (axi_awid),
      .o_axi_bready  (axi_bready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Edge: record the handshakes of the cycle that ends.
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!rst_n) begin
      aw_ids.delete();
      due.delete();
      due_at.delete();
      cpl_len_q.delete();
      cpl_beat = 0;
      n_wlast  = 0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        aw_ids.push_back(axi_awid == AXI_ID_STORE ? 1 : 0);
      end
      if (cpl_aw_valid && u_fv.cpl_aw_ready) begin
        cpl_len_q.push_back(32'(cpl_aw_len));
      end
      if (cpl_w_valid && u_fv.cpl_w_ready) begin
        cpl_beat = cpl_w_last ? 0 : cpl_beat + 1;
        if (cpl_w_last) void'(cpl_len_q.pop_front());
      end
      if (u_fv.axi_wvalid && axi_wready && u_fv.axi_wlast) begin
        n_wlast++;
      end
      // A burst is answerable once its AW and its last W beat were both accepted.
      while (aw_ids.size() != 0 && n_wlast != 0) begin
        due.push_back(aw_ids.pop_front());
        due_at.push_back(cyc + $urandom_range(25, 1));
        n_wlast--;
      end
      if (axi_bvalid && axi_bready) begin
        void'(due.pop_front());
        void'(due_at.pop_front());
        n_done <= n_done + 1;
      end
      for (int unsigned i = 0; i < NWR; i++) begin
        if (32'(wr_cnt[i]) == CFG.AXI_MAX_WR && (i == 0 ? cpl_aw_valid : st_aw_valid)) begin
          n_id_full <= n_id_full + 1;
        end
      end
      if (32'(wr_cnt[0]) + 32'(wr_cnt[1]) == CFG.AXI_MAX_WR && cpl_aw_valid && st_aw_valid) begin
        n_tot_full <= n_tot_full + 1;
      end
    end
  end

  task automatic drive();
    if (cyc % 1000 == 0) mode = $urandom_range(2);
    // completion client: AW held until accepted, beats of its oldest accepted burst
    if (!u_fv.cpl_wait_q) begin
      cpl_aw_valid      = (mode != 1) && ($urandom_range(3) == 0);
      cpl_aw_len        = AXI_LENW'($urandom_range(3));
      cpl_aw_addr       = AXI_AW'({$urandom(), $urandom()});
      cpl_aw_addr[11:0] = '0;
    end
    cpl_w_valid      = (cpl_len_q.size() != 0) && ($urandom_range(3) != 0);
    cpl_w_last       = (cpl_len_q.size() != 0) && (cpl_beat == cpl_len_q[0]);
    cpl_w_data       = WB'({$urandom(), $urandom()});
    cpl_w_strb       = '1;
    cpl_b_ready      = ($urandom_range(2) != 0);
    // store channel: requests may change (the store commits only buffered bursts)
    st_aw_valid      = (mode != 2) && ($urandom_range(1) == 0);
    st_aw_len        = BLENW'($urandom());
    st_aw_addr       = AXI_AW'({$urandom(), $urandom()});
    st_aw_addr[11:0] = '0;
    st_w_valid       = ($urandom_range(4) != 0);
    st_w_data        = WB'({$urandom(), $urandom()});
    st_w_strb        = NBY'($urandom());
    st_w_poison      = NSUB'($urandom());
    axi_awready      = ($urandom_range(3) != 0);
    axi_wready       = ($urandom_range(4) != 0);
    // subordinate: B of the oldest complete burst when due, held until BREADY
    if (!u_fv.b_wait_q) begin
      axi_bvalid = (due.size() != 0) && (cyc >= due_at[0]) && ($urandom_range(3) != 0);
      axi_bid    = (due.size() != 0) ? WR_ID[due[0]] : AXI_IDW'($urandom());
      axi_bresp  = 2'($urandom());
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cyc          = 0;
    n_id_full    = 0;
    n_tot_full   = 0;
    n_done       = 0;
    cpl_beat     = 0;
    n_wlast      = 0;
    mode         = 0;
    rst_n        = 1'b0;
    cpl_aw_valid = 1'b0;
    cpl_aw_addr  = '0;
    cpl_aw_len   = '0;
    cpl_w_valid  = 1'b0;
    cpl_w_data   = '0;
    cpl_w_strb   = '0;
    cpl_w_last   = 1'b0;
    cpl_b_ready  = 1'b1;
    st_aw_valid  = 1'b0;
    st_aw_addr   = '0;
    st_aw_len    = '0;
    st_w_valid   = 1'b0;
    st_w_data    = '0;
    st_w_strb    = '0;
    st_w_poison  = '0;
    axi_awready  = 1'b0;
    axi_wready   = 1'b0;
    axi_bvalid   = 1'b0;
    axi_bid      = '0;
    axi_bresp    = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (cyc < CYCLES) begin
      @(negedge clk);
      rst_n = !(cyc >= CYCLES / 2 && cyc < CYCLES / 2 + 3);
      if (!rst_n) begin
        cpl_aw_valid = 1'b0;
        axi_bvalid   = 1'b0;
      end else begin
        drive();
      end
    end
    @(negedge clk);
    if (u_fv.sva_fails != 0) begin
      $display("RESULT: FAIL %0d SVA failures", u_fv.sva_fails);
    end else if (n_id_full < 50 || n_tot_full < 50 || n_done < 500) begin
      $display("RESULT: FAIL stimulus too weak: %0d at ID limit, %0d at total, %0d bursts",
               n_id_full, n_tot_full, n_done);
    end else begin
      $display("bursts %0d, cycles with a request at its ID limit %0d, both at the total %0d",
               n_done, n_id_full, n_tot_full);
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
