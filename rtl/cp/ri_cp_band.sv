// ri_cp_band: band sequencer of a compute command (dataflow chapter, Band streaming).
// With ext_io the command runs in bands of band_rows output rows through two input and
// two output scratchpad buffers, in three stages that each take the bands in order: the
// load stage issues one DMA load task per band on the load port (none when the band's
// windows lie in the padding), the compute stage hands the band (cp_band_t) to the loop
// nest when its input buffer is full and its output buffer empty, and the store stage
// issues one DMA store task per band on the store port when its output buffer is full.
// A buffer is EMPTY, FILL (being written), FULL or DRAIN (being read): a load's done
// fills an input buffer, the nest's band-done pulse empties the input buffer and fills
// the output buffer, a store's done empties it. A resident command (ext_io = 0) is one
// band of every pixel with the layer's bases, no load and no store. Each stage keeps its
// own band position, advanced by one add per field and band (no multiply or divide).
// Latency: start to the band offer 1 cycle (resident); ext_io: start to the first load
// offer 4 cycles, a load's done, a band-done pulse or a store's done to the offers it
// enables 2 cycles (each stage prepares its next band's fields meanwhile). Handshakes:
// valid/ready on both task ports and the band port, offers registered, withdrawn the
// cycle after i_halt rises; i_ld_done and i_st_done one pulse per task; i_band_done one
// pulse per band in band order; o_done one pulse after the last band. A start may come
// while a resident command's band is handed out and not done (command overlap: that
// band's done pulse is routed to the execution sequencer, not here). o_bar_* are
// registered levels (one cycle behind the stage states).
module ri_cp_band
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_cp_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // command (layer, stream and pixel count stable from i_start until o_done or i_flush)
    input  logic              i_start,       // one-cycle pulse: run the bands of the command
    /* verilator lint_off UNUSEDSIGNAL */  // the sequencer uses the shape and base fields only
    input  layer_t            i_layer,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cp_stream_t        i_stream,
    input  logic       [31:0] i_pix_total,   // out_h * out_w
    input  logic              i_halt,        // abort or fatal: offer nothing new
    input  logic              i_flush,       // abort: return to idle, every buffer empty
    output logic              o_done,        // one-cycle pulse: the command's bands are done
    output logic              o_busy,
    // DMA load port (band loads)
    output logic              o_ld_valid,
    input  logic              i_ld_ready,
    output dma_task_t         o_ld_task,
    input  logic              i_ld_done,
    // DMA store port (band stores)
    output logic              o_st_valid,
    input  logic              i_st_ready,
    output dma_task_t         o_st_task,
    input  logic              i_st_done,
    // bands to the loop nest; i_band_done pulses when every job of the oldest band is done
    output logic              o_band_valid,
    input  logic              i_band_ready,
    output cp_band_t          o_band,
    input  logic              i_band_done,
    // barrier waits (levels, dataflow chapter)
    output logic              o_bar_load,
    output logic              o_bar_in,
    output logic              o_bar_out,
    output logic              o_bar_store
);

  localparam int unsigned RW = 21;  // signed input-row arithmetic: 2 * 65535 + 65535 < 2^20
  localparam int unsigned OW = 17;  // output rows left, 0..65535 plus the borrow

  typedef enum logic [1:0] {
    BUF_EMPTY = 2'd0,  // free for its producer
    BUF_FILL  = 2'd1,  // producer writing (load task, or the band's post-processor jobs)
    BUF_FULL  = 2'd2,  // complete, waiting for its consumer
    BUF_DRAIN = 2'd3   // consumer reading (window fills, or the store task)
  } buf_state_e;

  typedef enum logic [2:0] {
    LD_IDLE,  // no band left to load
    LD_PREP,  // clamp r0 and r1 to the input, external address
    LD_CALC,  // rows r1 - r0, nothing-to-load flag
    LD_WAIT,  // wait for an empty input buffer
    LD_REQ,   // offer the load task
    LD_BUSY   // wait for the load task's done
  } ld_state_e;

  typedef enum logic [1:0] {
    C_IDLE,  // no band left to hand out
    C_PREP,  // band fields: pixel count, input and output bases
    C_WAIT,  // wait for a full input buffer and an empty output buffer
    C_OFFER  // band offered to the nest
  } c_state_e;

  typedef enum logic [2:0] {
    S_IDLE,  // no band left to store
    S_PREP,  // rows of the band
    S_WAIT,  // wait for a full output buffer
    S_REQ,   // offer the store task
    S_BUSY   // wait for the store task's done (every B response)
  } s_state_e;

  // ------------------------------------------------------------ command constants
  logic                                 run_r;  // command in progress
  logic                                 ext_r;  // band streaming (else one resident band)
  logic        [      12:0]             rstep_r;  // band_rows * stride (input rows per band)
  logic        [    OW-1:0]             rows_r;  // band_rows, widened

  // ------------------------------------------------------------ buffers
  buf_state_e  [       1:0]             ib_r;
  buf_state_e  [       1:0]             ob_r;
  buf_state_e  [       1:0]             ib_nxt;
  buf_state_e  [       1:0]             ob_nxt;
  logic        [       1:0][SPM_AW-1:0] ib_base;
  logic        [       1:0][SPM_AW-1:0] ob_base;

  // ------------------------------------------------------------ load stage
  ld_state_e                            ld_st_r;
  ld_state_e                            ld_st_nxt;
  logic                                 ld_b_r;
  logic        [    OW-1:0]             ld_oleft_r;  // out_h - y0 of the band
  logic signed [    RW-1:0]             ld_r0raw_r;  // y0 * stride - pad_top
  logic signed [    RW-1:0]             ld_r1raw_r;  // y0 * stride - pad_top + in_span
  logic        [AXI_AW-1:0]             ld_off_r;  // (y0 * stride - pad_top) * in_row_pitch
  logic signed [    RW-1:0]             ld_r0_r;
  logic signed [    RW-1:0]             ld_r1_r;
  logic        [AXI_AW-1:0]             ld_ext_r;
  logic        [      15:0]             ld_rows_r;
  logic                                 ld_none_r;
  logic                                 ld_last_r;
  logic                                 ld_valid_r;
  dma_task_t                            ld_task_r;
  logic                                 ld_hs;  // load task accepted
  logic                                 ld_fin;  // band's load finished (done, or nothing to load)
  logic                                 ld_go;  // input buffer empty: start the band's load

  // ------------------------------------------------------------ compute stage
  c_state_e                             c_st_r;
  c_state_e                             c_st_nxt;
  logic                                 c_b_r;
  logic        [    OW-1:0]             c_oleft_r;
  logic        [      15:0]             c_y0_r;
  logic        [      31:0]             c_pleft_r;  // pixels from the band's first pixel to the end
  logic signed [    RW-1:0]             c_r0raw_r;
  logic        [SPM_AW-1:0]             c_off_r;  // r0raw * in_row_pitch (wraps)
  logic        [SPM_AW-1:0]             c_ooff_r;  // y0 * out_row_pitch (wraps)
  logic                                 band_valid_r;
  cp_band_t                             band_r;
  logic                                 c_hs;  // band taken by the nest
  logic                                 c_go;  // buffers ready: offer the band

  // ------------------------------------------------------------ band completion
  logic                                 d_b_r;  // buffers of the oldest band in the nest
  logic                                 d_fin;

  // ------------------------------------------------------------ store stage
  s_state_e                             s_st_r;
  s_state_e                             s_st_nxt;
  logic                                 s_b_r;
  logic        [    OW-1:0]             s_oleft_r;
  logic        [AXI_AW-1:0]             s_ext_r;  // ext_out + y0 * out_row_pitch
  logic        [      15:0]             s_rows_r;
  logic                                 s_last_r;
  logic                                 s_valid_r;
  dma_task_t                            st_task_r;
  logic                                 s_hs;
  logic                                 s_fin;
  logic                                 s_go;

  logic                                 done_nxt;
  logic                                 done_r;
  logic                                 bar_load_r;
  logic                                 bar_in_r;
  logic                                 bar_out_r;
  logic                                 bar_store_r;

  assign ib_base = {i_stream.in_buf1, i_stream.in_buf0};
  assign ob_base = {i_stream.out_buf1, i_stream.out_buf0};

  // ------------------------------------------------------------ handshakes and events
  assign ld_hs = ld_valid_r && i_ld_ready;
  assign c_hs = band_valid_r && i_band_ready;
  assign s_hs = s_valid_r && i_st_ready;
  assign ld_go = (ld_st_r == LD_WAIT) && (ib_r[ld_b_r] == BUF_EMPTY) && !i_halt;
  assign c_go  = (c_st_r == C_WAIT) && (ib_r[c_b_r] == BUF_FULL) &&
                 (ob_r[c_b_r] == BUF_EMPTY) && !i_halt;
  assign s_go = (s_st_r == S_WAIT) && (ob_r[s_b_r] == BUF_FULL) && !i_halt;
  assign ld_fin = (ld_go && ld_none_r) || ((ld_st_r == LD_BUSY) && i_ld_done);
  assign d_fin = run_r && ext_r && i_band_done;
  assign s_fin = (s_st_r == S_BUSY) && i_st_done;

  // ------------------------------------------------------------ stage FSMs
  always_comb begin
    ld_st_nxt = ld_st_r;
    case (ld_st_r)
      LD_PREP: ld_st_nxt = LD_CALC;
      LD_CALC: ld_st_nxt = LD_WAIT;
      LD_WAIT: if (ld_go) ld_st_nxt = ld_none_r ? (ld_last_r ? LD_IDLE : LD_PREP) : LD_REQ;
      LD_REQ:  if (ld_hs) ld_st_nxt = LD_BUSY;
      LD_BUSY: if (i_ld_done) ld_st_nxt = ld_last_r ? LD_IDLE : LD_PREP;
      default: ld_st_nxt = LD_IDLE;
    endcase
    if (i_start) begin
      ld_st_nxt = i_stream.ext_io ? LD_PREP : LD_IDLE;
    end
  end

  always_comb begin
    c_st_nxt = c_st_r;
    case (c_st_r)
      C_PREP:  c_st_nxt = C_WAIT;
      C_WAIT:  if (c_go) c_st_nxt = C_OFFER;
      C_OFFER: if (c_hs) c_st_nxt = band_r.last ? C_IDLE : C_PREP;
      default: c_st_nxt = C_IDLE;
    endcase
    if (i_start) begin
      c_st_nxt = i_stream.ext_io ? C_PREP : C_OFFER;
    end
  end

  always_comb begin
    s_st_nxt = s_st_r;
    case (s_st_r)
      S_PREP:  s_st_nxt = S_WAIT;
      S_WAIT:  if (s_go) s_st_nxt = S_REQ;
      S_REQ:   if (s_hs) s_st_nxt = S_BUSY;
      S_BUSY:  if (i_st_done) s_st_nxt = s_last_r ? S_IDLE : S_PREP;
      default: s_st_nxt = S_IDLE;
    endcase
    if (i_start) begin
      s_st_nxt = i_stream.ext_io ? S_PREP : S_IDLE;
    end
  end

  // ------------------------------------------------------------ buffer states
  // Events on one buffer exclude each other by its state: a producer acts only on an
  // EMPTY (or FILL) buffer, a consumer only on a FULL (or DRAIN) one.
  always_comb begin
    ib_nxt = ib_r;
    ob_nxt = ob_r;
    if (ld_hs) ib_nxt[ld_b_r] = BUF_FILL;
    if (ld_fin) ib_nxt[ld_b_r] = BUF_FULL;
    if (c_hs && ext_r) begin
      ib_nxt[c_b_r] = BUF_DRAIN;
      ob_nxt[c_b_r] = BUF_FILL;
    end
    if (d_fin) begin
      ib_nxt[d_b_r] = BUF_EMPTY;
      ob_nxt[d_b_r] = BUF_FULL;
    end
    if (s_hs) ob_nxt[s_b_r] = BUF_DRAIN;
    if (s_fin) ob_nxt[s_b_r] = BUF_EMPTY;
    if (i_start) begin
      ib_nxt = '{default: BUF_EMPTY};
      ob_nxt = '{default: BUF_EMPTY};
    end
  end

  // ------------------------------------------------------------ command and control
  assign done_nxt = run_r && !i_flush && (ext_r ? (s_fin && s_last_r) : i_band_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      run_r        <= 1'b0;
      ld_st_r      <= LD_IDLE;
      c_st_r       <= C_IDLE;
      s_st_r       <= S_IDLE;
      ib_r         <= '{default: BUF_EMPTY};
      ob_r         <= '{default: BUF_EMPTY};
      ld_valid_r   <= 1'b0;
      band_valid_r <= 1'b0;
      s_valid_r    <= 1'b0;
      ld_b_r       <= 1'b0;
      c_b_r        <= 1'b0;
      d_b_r        <= 1'b0;
      s_b_r        <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      if (i_start) begin
        run_r <= 1'b1;
      end else if (done_nxt) begin
        run_r <= 1'b0;
      end
      ld_st_r      <= ld_st_nxt;
      c_st_r       <= c_st_nxt;
      s_st_r       <= s_st_nxt;
      ib_r         <= ib_nxt;
      ob_r         <= ob_nxt;
      // Offers are registered; i_halt withdraws them in the next cycle.
      ld_valid_r   <= (ld_st_nxt == LD_REQ) && !i_halt;
      band_valid_r <= (c_st_nxt == C_OFFER) && !i_halt;
      s_valid_r    <= (s_st_nxt == S_REQ) && !i_halt;
      ld_b_r       <= i_start ? 1'b0 : ld_b_r ^ ld_fin;
      c_b_r        <= i_start ? 1'b0 : c_b_r ^ c_hs;
      d_b_r        <= i_start ? 1'b0 : d_b_r ^ d_fin;
      s_b_r        <= i_start ? 1'b0 : s_b_r ^ s_fin;
      done_r       <= done_nxt;
    end
  end

  // Command constants: registered at the start from the exec's command registers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ext_r   <= 1'b0;
      rstep_r <= '0;
      rows_r  <= '0;
    end else if (i_start) begin
      ext_r <= i_stream.ext_io;
      rstep_r <= (i_layer.stride == 2'd2) ? {i_stream.band_rows, 1'b0} : {1'b0, i_stream.band_rows};
      rows_r <= OW'(i_stream.band_rows);
    end
  end

  // ------------------------------------------------------------ load stage datapath
  // Band n: r0raw = n*R*S - pad_top, r0 = max(0, r0raw), r1 = min(in_h, r0raw + in_span);
  // external address ext_in + r0 * in_row_pitch = ext_in + (r0raw < 0 ? 0 : off).
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      ld_oleft_r <= OW'(i_layer.out_h);
      ld_r0raw_r <= -RW'(i_layer.pad_top);
      ld_r1raw_r <= RW'(i_stream.in_span) - RW'(i_layer.pad_top);
      ld_off_r   <= AXI_AW'(0) - i_stream.in_pad_off;
    end else if (ld_fin) begin
      ld_oleft_r <= ld_oleft_r - rows_r;
      ld_r0raw_r <= ld_r0raw_r + RW'(rstep_r);
      ld_r1raw_r <= ld_r1raw_r + RW'(rstep_r);
      ld_off_r   <= ld_off_r + i_stream.in_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ld_st_r == LD_PREP) begin
      ld_r0_r <= (ld_r0raw_r < 0) ? '0 : ld_r0raw_r;
      ld_r1_r <= (ld_r1raw_r > $signed(
          RW'(i_layer.in_h)
      )) ? $signed(
          RW'(i_layer.in_h)
      ) : ld_r1raw_r;
      ld_ext_r <= i_stream.ext_in + ((ld_r0raw_r < 0) ? '0 : ld_off_r);
      ld_last_r <= (ld_oleft_r <= rows_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ld_st_r == LD_CALC) begin
      ld_rows_r <= 16'(ld_r1_r - ld_r0_r);
      ld_none_r <= (ld_r1_r <= ld_r0_r);
    end
  end

  // A band's DMA task: one plane of rows at the same pitch on both sides (dataflow
  // chapter, Band streaming).
  function automatic dma_task_t band_task(
      input logic dir, input logic [AXI_AW-1:0] ext, input logic [SPM_AW-1:0] spm,
      input logic [15:0] row_bytes, input logic [15:0] rows, input logic [SPM_AW-1:0] pitch);
    dma_task_t t;
    t.dir              = dir;
    t.ext_addr         = ext;
    t.spm_addr         = spm;
    t.row_bytes        = row_bytes;
    t.rows             = rows;
    t.planes           = 16'd1;
    t.ext_row_stride   = 32'(pitch);
    t.ext_plane_stride = '0;
    t.spm_row_stride   = pitch;
    t.spm_plane_stride = '0;
    return t;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_task_r <= '0;
    end else if (ld_go && !ld_none_r) begin
      ld_task_r <= band_task(1'b0, ld_ext_r, ib_base[ld_b_r], i_stream.in_row_bytes, ld_rows_r,
                             i_layer.in_row_pitch);
    end
  end

  // ------------------------------------------------------------ compute stage datapath
  // Band n: oy0 = n*R, npix = min(band_pix, pixels left), input base
  // IB[b] - r0 * in_row_pitch, output base OB[b] - y0 * out_row_pitch (20-bit wrap).
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      c_oleft_r <= OW'(i_layer.out_h);
      c_y0_r    <= '0;
      c_pleft_r <= i_pix_total;
      c_r0raw_r <= -RW'(i_layer.pad_top);
      c_off_r   <= SPM_AW'(0) - i_stream.in_pad_off[SPM_AW-1:0];
      c_ooff_r  <= '0;
    end else if (c_hs) begin
      c_oleft_r <= c_oleft_r - rows_r;
      c_y0_r    <= c_y0_r + 16'(i_stream.band_rows);
      c_pleft_r <= c_pleft_r - i_stream.band_pix;
      c_r0raw_r <= c_r0raw_r + RW'(rstep_r);
      c_off_r   <= c_off_r + i_stream.in_step[SPM_AW-1:0];
      c_ooff_r  <= c_ooff_r + i_stream.out_step[SPM_AW-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_r <= '0;
    end else if (i_start) begin
      band_r.oy0      <= '0;
      band_r.npix     <= i_pix_total;
      band_r.in_base  <= i_layer.in_base;
      band_r.out_base <= i_layer.out_base;
      band_r.last     <= 1'b1;
    end else if (c_st_r == C_PREP) begin
      band_r.oy0      <= c_y0_r;
      band_r.npix     <= (c_pleft_r > i_stream.band_pix) ? i_stream.band_pix : c_pleft_r;
      band_r.in_base  <= ib_base[c_b_r] - ((c_r0raw_r < 0) ? '0 : c_off_r);
      band_r.out_base <= ob_base[c_b_r] - c_ooff_r;
      band_r.last     <= (c_oleft_r <= rows_r);
    end
  end

  // ------------------------------------------------------------ store stage datapath
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      s_oleft_r <= OW'(i_layer.out_h);
      s_ext_r   <= i_stream.ext_out;
    end else if (s_fin) begin
      s_oleft_r <= s_oleft_r - rows_r;
      s_ext_r   <= s_ext_r + i_stream.out_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s_st_r == S_PREP) begin
      s_rows_r <= (s_oleft_r > rows_r) ? 16'(rows_r) : 16'(s_oleft_r);
      s_last_r <= (s_oleft_r <= rows_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_task_r <= '0;
    end else if (s_go) begin
      st_task_r <= band_task(1'b1, s_ext_r, ob_base[s_b_r], i_stream.out_row_bytes, s_rows_r,
                             i_layer.out_row_pitch);
    end
  end

  // ------------------------------------------------------------ barrier waits
  // A stage with a band left that is not busy with one waits while its buffer condition
  // is false; the compute stage only once the nest can take a band.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bar_load_r  <= 1'b0;
      bar_in_r    <= 1'b0;
      bar_out_r   <= 1'b0;
      bar_store_r <= 1'b0;
    end else begin
      bar_load_r  <= run_r && ext_r && !i_halt && !i_flush &&
                     (ld_st_r == LD_PREP || ld_st_r == LD_CALC || ld_st_r == LD_WAIT) &&
                     (ib_r[ld_b_r] != BUF_EMPTY);
      bar_in_r    <= run_r && ext_r && !i_halt && !i_flush && i_band_ready &&
                     (c_st_r == C_PREP || c_st_r == C_WAIT) && (ib_r[c_b_r] != BUF_FULL);
      bar_out_r   <= run_r && ext_r && !i_halt && !i_flush && i_band_ready &&
                     (c_st_r == C_PREP || c_st_r == C_WAIT) && (ib_r[c_b_r] == BUF_FULL) &&
                     (ob_r[c_b_r] != BUF_EMPTY);
      bar_store_r <= run_r && ext_r && !i_halt && !i_flush &&
                     (s_st_r == S_PREP || s_st_r == S_WAIT) && (ob_r[s_b_r] != BUF_FULL);
    end
  end

  // ------------------------------------------------------------ outputs
  assign o_ld_valid   = ld_valid_r;
  assign o_ld_task    = ld_task_r;
  assign o_st_valid   = s_valid_r;
  assign o_st_task    = st_task_r;
  assign o_band_valid = band_valid_r;
  assign o_band       = band_r;
  assign o_done       = done_r;
  assign o_busy       = run_r;
  assign o_bar_load   = bar_load_r;
  assign o_bar_in     = bar_in_r;
  assign o_bar_out    = bar_out_r;
  assign o_bar_store  = bar_store_r;

  // ------------------------------------------------------------ elaboration checks
  if ($bits(i_stream.band_rows) != 12 || CFG.SPM_BYTES > (1 << SPM_AW)) begin : g_bad_types
    $error("ri_cp_band: band_rows must be 12 bits and buffers addressable in SPM_AW bits");
  end

  // ------------------------------------------------------------ assertions
`ifndef SYNTHESIS
  // Bands counted by stage (simulation only): loads finished, bands handed to the nest,
  // bands done in the nest, stores started and stores done.
  logic [15:0] n_ld_r;
  logic [15:0] n_c_r;
  logic [15:0] n_d_r;
  logic [15:0] n_s_r;
  logic [15:0] n_sd_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      n_ld_r <= '0;
      n_c_r  <= '0;
      n_d_r  <= '0;
      n_s_r  <= '0;
      n_sd_r <= '0;
    end else begin
      n_ld_r <= n_ld_r + 16'(ld_fin);
      n_c_r  <= n_c_r + 16'(c_hs);
      n_d_r  <= n_d_r + 16'(run_r && i_band_done);
      n_s_r  <= n_s_r + 16'(s_hs);
      n_sd_r <= n_sd_r + 16'(s_fin);
    end
  end

  // Offers are stable until taken, except withdrawal on halt.
  a_ld_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_ld_valid && !i_ld_ready && !i_halt |=> o_ld_valid && $stable(
      o_ld_task
  ));
  a_st_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_st_valid && !i_st_ready && !i_halt |=> o_st_valid && $stable(
      o_st_task
  ));
  a_band_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_band_valid && !i_band_ready && !i_halt |=> o_band_valid && $stable(
      o_band
  ));
  // One task per port: an offer only while no task of the stage runs, and a done pulse
  // of the command's port only for the task that runs.
  a_ld_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ld_valid |-> ld_st_r == LD_REQ);
  a_st_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_st_valid |-> s_st_r == S_REQ);
  a_ld_done_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_r && ext_r && i_ld_done |-> ld_st_r == LD_BUSY);
  a_st_done_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_r && ext_r && i_st_done |-> s_st_r == S_BUSY);
  a_no_task_resident :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_r && !ext_r |-> !o_ld_valid && !o_st_valid);
  // Buffer states follow EMPTY -> FILL -> FULL -> DRAIN -> EMPTY (an input buffer goes
  // from EMPTY to FULL at once when its band loads nothing).
  for (genvar i = 0; i < 2; i++) begin : g_buf_chk
    a_ib_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_start)
      ib_nxt[i] != ib_r[i] |->
        (ib_r[i] == BUF_EMPTY && (ib_nxt[i] == BUF_FILL || ib_nxt[i] == BUF_FULL)) ||
        (ib_r[i] == BUF_FILL && ib_nxt[i] == BUF_FULL) ||
        (ib_r[i] == BUF_FULL && ib_nxt[i] == BUF_DRAIN) ||
        (ib_r[i] == BUF_DRAIN && ib_nxt[i] == BUF_EMPTY));
    a_ob_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush || i_start)
      ob_nxt[i] != ob_r[i] |->
        (ob_r[i] == BUF_EMPTY && ob_nxt[i] == BUF_FILL) ||
        (ob_r[i] == BUF_FILL && ob_nxt[i] == BUF_FULL) ||
        (ob_r[i] == BUF_FULL && ob_nxt[i] == BUF_DRAIN) ||
        (ob_r[i] == BUF_DRAIN && ob_nxt[i] == BUF_EMPTY));
  end
  // Band order and barriers: band k is loaded after band k-2 is done, handed to the nest
  // after its own load and the store of band k-2, stored after it is done.
  a_ld_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ld_hs || (ld_go && ld_none_r)) |-> n_ld_r <= n_d_r + 16'd1);
  a_c_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_hs && ext_r |-> n_c_r < n_ld_r && n_c_r <= n_sd_r + 16'd1);
  a_s_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s_hs |-> n_s_r < n_d_r);
  // One done pulse per band handed out, and one command done.
  a_done_per_band :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r && i_band_done |-> n_d_r < n_c_r);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  // A start finds the sequencer idle, or (command overlap) a resident command whose band
  // is handed out and whose done the execution sequencer takes from the nest.
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !run_r || (!ext_r && c_st_r == C_IDLE && !band_valid_r));
`endif

endmodule
