// ri_tb_dma: unit testbench of the DMA engine (ri_dma_top), written from the DMA chapter
// of the architecture, the DMA descriptor fields and the DMA task struct. Around the DUT:
//  - an AXI responder: random or fixed read latency, read data reordered across IDs (in
//    order within an ID, beats of different IDs interleaved), random R gaps, B responses
//    after a random latency, random AR/AW/W ready; per-lane RPOISON and per-beat SLVERR /
//    DECERR drawn from a hash of the address, so a re-read beat carries the same error;
//  - a scratchpad model on the two scratchpad ports: random ready, read data exactly
//    SPM_RD_LAT cycles after acceptance, byte-strobed writes.
// Checks: byte-exact destination (and untouched neighbours) against the task model; the
// poison of every written lane (scratchpad sub-word or WPOISON lane) is exactly the OR of
// the source poison of the bytes written into it; INCR bursts of at most 16 full-size
// beats that never cross 4 KiB; AXI payload stable while valid waits; W beats match AWLEN
// with WLAST; outstanding reads and writes within the configuration's limits; one done
// pulse per task on its own port, after the last scratchpad write (load) or last B
// response (store), with the expected error class and poison count of that task; o_idle
// only with no task on either port. A load task and a store task may run at the same
// time (the load and store ports are driven independently). The command processor's
// fetch and completion clients are idle except in parity_fatal (IDs 31 and 32), where
// the bench pushes fetch AR requests and completion record writes. Tests (+TEST=):
// load, store, mixed, poison, perf (one task at a time); conc, conc_rderr, conc_wrerr,
// conc_poison, conc_timeout,
// conc_abort, conc_done, conc_perf, latency (both ports, see their files); parity,
// parity_fatal (internal FIFO parity injection, ri_tb_dma_t_parity.svh).
module ri_tb_dma;
  import ri_cfg_pkg::*;
  import ri_pkg::*;

  localparam ri_cfg_pkg::cfg_t CFG =
`ifdef RI_CONFIG_SENSOR
      ri_cfg_pkg::CFG_SENSOR;
`else
      ri_cfg_pkg::CFG_VISION;
`endif

  localparam int unsigned WB    = CFG.WORD_BITS;
  localparam int unsigned NBY   = WB / 8;
  localparam int unsigned NSUB  = WB / SUB_BITS;
  localparam int unsigned WA    = spm_waddr_w(CFG);
  localparam int unsigned SZ    = $clog2(NBY);
  localparam int unsigned WATCHDOG = 2_000_000;

  // ---------------------------------------------------------------- DUT signals
  logic                clk;
  logic                rst_n;
  csr_t                csr;
  logic                abort;
  logic                idle;
  logic                fetch_ar_valid;
  logic                fetch_ar_ready;
  logic [AXI_AW-1:0]   fetch_ar_addr;
  logic [AXI_LENW-1:0] fetch_ar_len;
  logic                fetch_r_valid;
  logic [WB-1:0]       fetch_r_data;
  logic [NSUB-1:0]     fetch_r_poison;
  logic [1:0]          fetch_r_resp;
  logic                fetch_r_last;
  logic                cpl_aw_valid;
  logic                cpl_aw_ready;
  logic [AXI_AW-1:0]   cpl_aw_addr;
  logic [AXI_LENW-1:0] cpl_aw_len;
  logic                cpl_w_valid;
  logic                cpl_w_ready;
  logic [WB-1:0]       cpl_w_data;
  logic [NBY-1:0]      cpl_w_strb;
  logic                cpl_w_last;
  logic                cpl_b_valid;
  logic [1:0]          cpl_b_resp;
  logic                spm_rd_valid;
  logic                spm_rd_ready;
  logic [WA-1:0]       spm_rd_addr;
  logic                spm_rd_rsp_valid;
  logic [WB-1:0]       spm_rd_rsp_data;
  logic [NSUB-1:0]     spm_rd_rsp_poison;
  logic                spm_wr_valid;
  logic                spm_wr_ready;
  logic [WA-1:0]       spm_wr_addr;
  logic [WB-1:0]       spm_wr_data;
  logic [NBY-1:0]      spm_wr_strb;
  logic [NSUB-1:0]     spm_wr_poison;
  logic                awvalid;
  logic                awready;
  logic [AXI_IDW-1:0]  awid;
  logic [AXI_AW-1:0]   awaddr;
  logic [AXI_LENW-1:0] awlen;
  logic [2:0]          awsize;
  logic [1:0]          awburst;
  logic [3:0]          awcache;
  logic [2:0]          awprot;
  logic                wvalid;
  logic                wready;
  logic [WB-1:0]       wdata;
  logic [NBY-1:0]      wstrb;
  logic                wlast;
  logic [NSUB-1:0]     wpoison;
  logic                bvalid;
  logic                bready;
  logic [AXI_IDW-1:0]  bid;
  logic [1:0]          bresp;
  logic                arvalid;
  logic                arready;
  logic [AXI_IDW-1:0]  arid;
  logic [AXI_AW-1:0]   araddr;
  logic [AXI_LENW-1:0] arlen;
  logic [2:0]          arsize;
  logic [1:0]          arburst;
  logic [3:0]          arcache;
  logic [2:0]          arprot;
  logic                rvalid;
  logic                rready;
  logic [AXI_IDW-1:0]  rid;
  logic [WB-1:0]       rdata;
  logic [1:0]          rresp;
  logic                rlast;
  logic [NSUB-1:0]     rpoison;
  err_evt_t            err;
  logic                hung;
  logic                inj_done;

  // task ports: the load port and the store port are driven independently
  logic      ld_valid;
  logic      ld_ready;
  dma_task_t ld_task_in;
  logic      ld_done;
  dma_done_t ld_result;
  logic      st_valid;
  logic      st_ready;
  dma_task_t st_task_in;
  logic      st_done;
  dma_done_t st_result;

  ri_dma_top #(
      .CFG(CFG)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_csr              (csr),
      .i_ld_task_valid    (ld_valid),
      .o_ld_task_ready    (ld_ready),
      .i_ld_task          (ld_task_in),
      .o_ld_done          (ld_done),
      .o_ld_result        (ld_result),
      .i_st_task_valid    (st_valid),
      .o_st_task_ready    (st_ready),
      .i_st_task          (st_task_in),
      .o_st_done          (st_done),
      .o_st_result        (st_result),
      .i_abort            (abort),
      .o_idle             (idle),
      .i_fetch_ar_valid   (fetch_ar_valid),
      .o_fetch_ar_ready   (fetch_ar_ready),
      .i_fetch_ar_addr    (fetch_ar_addr),
      .i_fetch_ar_len     (fetch_ar_len),
      .o_fetch_r_valid    (fetch_r_valid),
      .i_fetch_r_ready    (1'b1),
      .o_fetch_r_data     (fetch_r_data),
      .o_fetch_r_poison   (fetch_r_poison),
      .o_fetch_r_resp     (fetch_r_resp),
      .o_fetch_r_last     (fetch_r_last),
      .i_cpl_aw_valid     (cpl_aw_valid),
      .o_cpl_aw_ready     (cpl_aw_ready),
      .i_cpl_aw_addr      (cpl_aw_addr),
      .i_cpl_aw_len       (cpl_aw_len),
      .i_cpl_w_valid      (cpl_w_valid),
      .o_cpl_w_ready      (cpl_w_ready),
      .i_cpl_w_data       (cpl_w_data),
      .i_cpl_w_strb       (cpl_w_strb),
      .i_cpl_w_last       (cpl_w_last),
      .o_cpl_b_valid      (cpl_b_valid),
      .i_cpl_b_ready      (1'b1),
      .o_cpl_b_resp       (cpl_b_resp),
      .o_spm_rd_valid     (spm_rd_valid),
      .i_spm_rd_ready     (spm_rd_ready),
      .o_spm_rd_addr      (spm_rd_addr),
      .i_spm_rd_rsp_valid (spm_rd_rsp_valid),
      .i_spm_rd_rsp_data  (spm_rd_rsp_data),
      .i_spm_rd_rsp_poison(spm_rd_rsp_poison),
      .o_spm_wr_valid     (spm_wr_valid),
      .i_spm_wr_ready     (spm_wr_ready),
      .o_spm_wr_addr      (spm_wr_addr),
      .o_spm_wr_data      (spm_wr_data),
      .o_spm_wr_strb      (spm_wr_strb),
      .o_spm_wr_poison    (spm_wr_poison),
      .o_axi_awvalid      (awvalid),
      .i_axi_awready      (awready),
      .o_axi_awid         (awid),
      .o_axi_awaddr       (awaddr),
      .o_axi_awlen        (awlen),
      .o_axi_awsize       (awsize),
      .o_axi_awburst      (awburst),
      .o_axi_awcache      (awcache),
      .o_axi_awprot       (awprot),
      .o_axi_wvalid       (wvalid),
      .i_axi_wready       (wready),
      .o_axi_wdata        (wdata),
      .o_axi_wstrb        (wstrb),
      .o_axi_wlast        (wlast),
      .o_axi_wpoison      (wpoison),
      .i_axi_bvalid       (bvalid),
      .o_axi_bready       (bready),
      .i_axi_bid          (bid),
      .i_axi_bresp        (bresp),
      .o_axi_arvalid      (arvalid),
      .i_axi_arready      (arready),
      .o_axi_arid         (arid),
      .o_axi_araddr       (araddr),
      .o_axi_arlen        (arlen),
      .o_axi_arsize       (arsize),
      .o_axi_arburst      (arburst),
      .o_axi_arcache      (arcache),
      .o_axi_arprot       (arprot),
      .i_axi_rvalid       (rvalid),
      .o_axi_rready       (rready),
      .i_axi_rid          (rid),
      .i_axi_rdata        (rdata),
      .i_axi_rresp        (rresp),
      .i_axi_rlast        (rlast),
      .i_axi_rpoison      (rpoison),
      .o_err              (err),
      .o_hung             (hung),
      .o_inj_done         (inj_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------- state
  typedef struct {
    logic [AXI_IDW-1:0] id;
    logic [AXI_AW-1:0]  addr;
    int unsigned        len;    // beats
    int unsigned        beat;   // next beat to return
    int unsigned        ready;  // cycle from which data may return
  } rburst_t;

  typedef struct {
    logic [AXI_IDW-1:0] id;
    logic [AXI_AW-1:0]  addr;
    int unsigned        len;
    int unsigned        beat;
  } wburst_t;

  typedef struct {
    logic [AXI_IDW-1:0] id;
    logic [1:0]         resp;
    int unsigned        ready;
  } bresp_t;

  typedef struct {
    int unsigned     due;
    logic [WB-1:0]   data;
    logic [NSUB-1:0] poison;
  } srsp_t;

  int unsigned     cyc;
  int unsigned     errors;
  string           first_error;

  // external memory: written bytes; unwritten bytes read a hash of the address
  logic [7:0]      ext_mem[logic [AXI_AW-1:0]];
  // scratchpad model: written bytes and lane poison; unwritten bytes read a hash
  logic [7:0]      spm_mem[int unsigned];
  bit              spm_pois[int unsigned];  // per 64-bit lane (byte address >> 3)

  rburst_t         rb_q[$];        // outstanding read bursts, in AR order
  wburst_t         aw_q[$];        // accepted AW awaiting W data
  bresp_t          b_q[$];
  srsp_t           srsp_q[$];
  int unsigned     rd_out;
  int unsigned     wr_out;
  int unsigned     rd_out_max;
  int unsigned     wr_out_max;
  int unsigned     rd_out_id[16];
  int unsigned     n_ar;
  int unsigned     n_aw;
  int unsigned     n_rbeats;
  int unsigned     n_wbeats;
  int unsigned     n_b;
  int unsigned     n_done;
  int unsigned     n_err_evt[2];       // o_err reports of the load (0) and store (1) path
  int unsigned     n_spm_wr;
  int unsigned     n_pois_lane_wr[2];  // poisoned lanes written by loads (0) and stores (1)
  int unsigned     n_both_cyc;         // cycles with a task active on both ports
  int unsigned     n_rw_cyc;           // cycles with an R and a W handshake
  int unsigned     n_same_done;        // cycles in which both ports pulsed done
  int unsigned     interleaves;
  int unsigned     reorders;
  logic [AXI_IDW-1:0] last_rid;

  // held R and B presentations
  bit              r_hold;
  int              r_idx;
  bit              b_hold;
  int              b_idx;

  // responder and scratchpad knobs
  int unsigned     lat_min;
  int unsigned     lat_max;
  int unsigned     p_arready;
  int unsigned     p_awready;
  int unsigned     p_wready;
  int unsigned     p_rgap;       // percent of cycles R shows nothing even with data ready
  int unsigned     p_spm_rd;
  int unsigned     p_spm_wr;
  int unsigned     p_rpoison;    // per lane, per mille
  int unsigned     p_rerr;       // per beat, per mille
  int unsigned     salt;
  int unsigned     b_lat_max;

  // task model per port (0 load, 1 store)
  dma_task_t       cur_task[2];
  bit              task_active[2];
  bit              task_aborted[2];   // the task was drained by an abort
  int unsigned     task_no;
  int unsigned     task_id[2];
  logic [AXI_AW-1:0] map_e2s[logic [AXI_AW-1:0]];  // store: ext byte -> scratchpad byte
  logic [AXI_AW-1:0] map_s2e[int unsigned];        // load: scratchpad byte -> ext byte
  int unsigned     perf_busy;
  int unsigned     perf_first;
  int unsigned     perf_first_r;
  int unsigned     perf_last;
  int unsigned     r_hs_cyc[$];       // R and W handshake cycles while perf_on
  int unsigned     w_hs_cyc[$];
  bit              perf_on;

  // payload stability
  bit              ar_wait;
  logic [AXI_AW+AXI_IDW+AXI_LENW-1:0] ar_prev;
  bit              aw_wait;
  logic [AXI_AW+AXI_IDW+AXI_LENW-1:0] aw_prev;
  bit              w_wait;
  logic [WB+NBY+NSUB:0] w_prev;
  bit              sw_wait;
  logic [WA+WB+NBY+NSUB-1:0] sw_prev;
  bit              sr_wait;
  logic [WA-1:0]   sr_prev;

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors < 30) $display("ERROR @cycle %0d: %s", cyc, msg);
  endtask

  function automatic logic [7:0] hash8(input logic [63:0] a, input int unsigned s);
    logic [63:0] h;
    h = (a ^ 64'(s)) * 64'h9E3779B97F4A7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58476D1CE4E5B9;
    return h[39:32];
  endfunction

  function automatic int unsigned hash_pm(input logic [63:0] a, input int unsigned s);
    logic [63:0] h;
    h = (a + 64'(s) * 64'h632BE59BD9B4E019) * 64'h9E3779B97F4A7C15;
    h = h ^ (h >> 31);
    return int'(h[40:31]) % 1000;
  endfunction

  function automatic logic [7:0] ext_rd(input logic [AXI_AW-1:0] a);
    if (ext_mem.exists(a)) return ext_mem[a];
    return hash8(64'(a), 32'h51);
  endfunction

  function automatic logic [7:0] spm_rd(input int unsigned a);
    if (spm_mem.exists(a)) return spm_mem[a];
    return hash8(64'(a), 32'hA7);
  endfunction

  // lanes poisoned by a parity injection (parity test): scratchpad lanes whose response
  // lane failed (by byte address >> 3), external source lanes whose reorder-buffer lane
  // failed (by byte address >> 3)
  bit              xpois_spm[int unsigned];
  bit              xpois_ext[logic [AXI_AW-1:0]];

  function automatic bit spm_lane_pois(input int unsigned a);
    if (xpois_spm.exists(a >> 3)) return 1'b1;
    return spm_pois.exists(a >> 3) ? spm_pois[a>>3] : 1'b0;
  endfunction

  // responder error model, deterministic per address within a task
  function automatic bit lane_rpoison(input logic [AXI_AW-1:0] a);
    return hash_pm(64'(a >> 3), salt) < p_rpoison;
  endfunction
  function automatic logic [1:0] beat_resp(input logic [AXI_AW-1:0] a);
    int unsigned h;
    h = hash_pm(64'(a / NBY) ^ 64'h5555, salt);
    if (h < p_rerr / 2) return AXI_RESP_DECERR;
    if (h < p_rerr) return AXI_RESP_SLVERR;
    return AXI_RESP_OKAY;
  endfunction
  // a source byte is poisoned when its lane had RPOISON or its beat an error response
  function automatic bit ext_src_pois(input logic [AXI_AW-1:0] a);
    return lane_rpoison(a) || (beat_resp(a) != AXI_RESP_OKAY) || xpois_ext.exists(a >> 3);
  endfunction

  `include "ri_tb_dma_step.svh"
  `include "ri_tb_dma_task.svh"
  `include "ri_tb_dma_tests.svh"
  `include "ri_tb_dma_t_conc.svh"
  `include "ri_tb_dma_t_conc_rderr.svh"
  `include "ri_tb_dma_t_conc_wrerr.svh"
  `include "ri_tb_dma_t_conc_poison.svh"
  `include "ri_tb_dma_t_conc_timeout.svh"
  `include "ri_tb_dma_t_conc_abort.svh"
  `include "ri_tb_dma_t_conc_done.svh"
  `include "ri_tb_dma_t_conc_perf.svh"
  `include "ri_tb_dma_t_latency.svh"

  `include "ri_tb_dma_t_parity.svh"


  // ---------------------------------------------------------------- main
  initial begin
    string test_name;
    int    seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    $display("ri_tb_dma: test %s seed %0d, %0d-bit AXI, %0d reads / %0d writes, ROB %0d",
             test_name, seed, WB, CFG.AXI_MAX_RD, CFG.AXI_MAX_WR, CFG.ROB_BEATS);
    tb_reset_state();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        case (test_name)
          "load":   t_load();
          "store":  t_store();
          "mixed":  t_mixed();
          "poison": t_poison();
          "perf":   t_perf();
          "conc":       t_conc();
          "conc_rderr": t_conc_rderr();
          "conc_wrerr": t_conc_wrerr();
          "conc_poison": t_conc_poison();
          "conc_timeout": t_conc_timeout();
          "conc_abort": t_conc_abort();
          "conc_done":  t_conc_done();
          "conc_perf":  t_conc_perf();
          "latency":    t_latency();
          "parity":     t_parity();
          "parity_fatal": t_parity_fatal();
          default:  fail($sformatf("unknown test '%s'", test_name));
        endcase
      end
      begin
        wait (cyc >= WATCHDOG);
        fail($sformatf("watchdog: %0d cycles", WATCHDOG));
      end
    join_any
    $display("dma: %0d tasks, %0d AR, %0d R beats, %0d AW, %0d W beats, %0d B; max outstanding"
             , n_done, n_ar, n_rbeats, n_aw, n_wbeats, n_b);
    $display("dma: %0d cycles with both ports active, %0d with R and W beats, %0d same-cycle done",
             n_both_cyc, n_rw_cyc, n_same_done);
    $display("dma: reads %0d (limit %0d), writes %0d (limit %0d); %0d ID switches, %0d reorders",
             rd_out_max, CFG.AXI_MAX_RD, wr_out_max, CFG.AXI_MAX_WR, interleaves, reorders);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors, first: %s", errors, first_error);
    $finish;
  end
endmodule
