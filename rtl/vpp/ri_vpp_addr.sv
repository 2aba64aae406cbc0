// ri_vpp_addr: output addresses of a post-processor job. For the job's pixel p (raster
// order from (oy0, ox0), wrapping at out_w) it computes the byte address of channel ch0,
//   out_base + oy * out_row_pitch + ox * out_pix_pitch + ch0,
// with the job's own out_base (the layer's or the band's base), and holds it in
// o_pix_addr[p] until the next start. Two multiply stages form the first pixel's
// address, then one pixel per cycle follows by addition (next column, or the next row's
// start when the column wraps), so no divide or modulo is needed.
// The job fields (out_base, oy0, ox0, ch0) are sampled at i_start. Latency: o_done
// rises 2 + NUM_LANES cycles after i_start and stays high until the next i_start.
// Addresses wrap modulo the scratchpad byte address width.
module ri_vpp_addr
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned L = CFG.NUM_LANES,
    localparam int unsigned PW = clog2(CFG.NUM_LANES + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic                          i_start,
    input  logic [SPM_AW-1:0]             i_out_base,   // the job's, with i_start
    input  logic [      15:0]             i_out_w,
    input  logic [SPM_AW-1:0]             i_row_pitch,
    input  logic [      15:0]             i_pix_pitch,
    input  logic [      15:0]             i_oy0,
    input  logic [      15:0]             i_ox0,
    input  logic [SPM_AW-1:0]             i_ch0,        // byte offset of channel ch0
    output logic                          o_done,
    output logic [     L-1:0][SPM_AW-1:0] o_pix_addr
);

  typedef enum logic [1:0] {
    A_IDLE = 2'd0,  // addresses valid (or none computed yet)
    A_MUL  = 2'd1,  // products registered
    A_BASE = 2'd2,  // first address being formed
    A_STEP = 2'd3   // one pixel per cycle
  } a_state_e;

  a_state_e              state_r;
  a_state_e              state_nxt;
  logic     [    PW-1:0] pix_r;  // pixel being written
  logic     [      15:0] ox_r;  // its output column
  logic     [SPM_AW-1:0] row_base_r;  // out_base + oy * out_row_pitch + ch0 of its row
  logic     [SPM_AW-1:0] addr_r;  // its address
  logic     [SPM_AW-1:0] mul_row_r;  // oy0 * out_row_pitch (low bits)
  logic     [SPM_AW-1:0] mul_pix_r;  // ox0 * out_pix_pitch (low bits)
  logic     [      15:0] ox0_r;  // job fields, held after the job handshake
  logic     [SPM_AW-1:0] ch0_r;
  logic     [SPM_AW-1:0] base_r;
  logic                  done_r;
  logic                  wrap;

  assign wrap = (ox_r + 16'd1 == i_out_w);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      A_IDLE:  if (i_start) state_nxt = A_MUL;
      A_MUL:   state_nxt = A_BASE;
      A_BASE:  state_nxt = A_STEP;
      A_STEP:  if (32'(pix_r) == L - 1) state_nxt = A_IDLE;
      default: state_nxt = A_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= A_IDLE;
      done_r  <= 1'b0;
      pix_r   <= '0;
    end else if (i_flush) begin
      state_r <= A_IDLE;
      done_r  <= 1'b0;
      pix_r   <= '0;
    end else begin
      state_r <= state_nxt;
      if (i_start) begin
        done_r <= 1'b0;
      end else if (state_r == A_STEP && state_nxt == A_IDLE) begin
        done_r <= 1'b1;
      end
      if (state_r == A_STEP) begin
        pix_r <= pix_r + PW'(1);
      end else begin
        pix_r <= '0;
      end
    end
  end

  // Products of the first pixel's position, truncated to the address width.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mul_row_r <= SPM_AW'(i_oy0 * i_row_pitch);
      mul_pix_r <= SPM_AW'(i_ox0 * i_pix_pitch);
      ox0_r     <= i_ox0;
      ch0_r     <= i_ch0;
      base_r    <= i_out_base;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == A_MUL) begin
      row_base_r <= base_r + mul_row_r + ch0_r;
      ox_r       <= ox0_r;
    end else if (state_r == A_BASE) begin
      addr_r <= row_base_r + mul_pix_r;
    end else if (state_r == A_STEP) begin
      if (wrap) begin
        ox_r       <= '0;
        row_base_r <= row_base_r + i_row_pitch;
        addr_r     <= row_base_r + i_row_pitch;
      end else begin
        ox_r   <= ox_r + 16'd1;
        addr_r <= addr_r + SPM_AW'(i_pix_pitch);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < L; p++) begin
      if (state_r == A_STEP && 32'(pix_r) == p) begin
        o_pix_addr[p] <= addr_r;
      end
    end
  end

  assign o_done = done_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == A_IDLE))
  else $error("ri_vpp_addr: start while addresses are being computed");
`endif

endmodule
