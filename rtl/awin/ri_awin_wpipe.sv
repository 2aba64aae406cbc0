// ri_awin_wpipe: read-response alignment and buffer write bus of the activation window.
// Every write operation leaving the request stage enters a SPM_RD_LAT-deep delay line,
// so an operation with a read reaches the end of the line in the cycle its response
// arrives (fixed latency, no response backpressure). There the response word is
// rotated so that word byte (j + rot) mod WBY lands on window position j, per-sub-word
// poison becomes per-byte poison the same way, and positions outside the memory part
// take the pad value (out-of-bounds tap) or zero (channels >= in_c) with no poison (all
// written positions are poisoned for an operation that failed a data parity check); a
// BF16 element is a byte pair from an even window position, so the 16-bit pad value
// goes low byte to even, high byte to odd positions.
// The result is registered as the buffer write bus (one column = one pixel, byte
// enables over the window positions): latency from read acceptance to the write bus
// SPM_RD_LAT + 1 cycles, buffer written one cycle later. A flush empties the line;
// responses to reads accepted before it arrive with no operation and are dropped.
module ri_awin_wpipe
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned L    = CFG.NUM_LANES,
    localparam int unsigned WC   = CFG.WIN_CH,
    localparam int unsigned WB   = CFG.WORD_BITS,
    localparam int unsigned WBY  = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned OB   = $clog2(WBY),
    localparam int unsigned JW   = $clog2(WC + 1),
    localparam int unsigned PW   = (L > 1) ? $clog2(L) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush,
    input  logic [    15:0]      i_pad,         // pad value (INT8 in [7:0], BF16 all 16)
    input  logic                 i_bf16,        // BF16 layer: elements are byte pairs
    // write operation from the request stage
    input  logic                 i_op_valid,
    input  logic                 i_op_rd,
    input  logic                 i_op_buf,
    input  logic [  PW-1:0]      i_op_pix,
    input  logic [  JW-1:0]      i_op_jlo,
    input  logic [  JW-1:0]      i_op_jmem,
    input  logic [  JW-1:0]      i_op_jhi,
    input  logic [  OB-1:0]      i_op_rot,
    input  logic                 i_op_oob,
    input  logic                 i_op_last,
    input  logic                 i_op_poison,   // poison every written position
    // scratchpad window port, response side
    input  logic                 i_rsp_valid,
    input  logic [  WB-1:0]      i_rsp_data,
    input  logic [NSUB-1:0]      i_rsp_poison,
    // buffer write bus
    output logic                 o_wr_valid,
    output logic                 o_wr_buf,
    output logic [  PW-1:0]      o_wr_pix,
    output logic [  WC-1:0]      o_wr_we,
    output logic [  WC-1:0][7:0] o_wr_data,
    output logic [  WC-1:0]      o_wr_poison,
    output logic                 o_wr_last,     // last write of the fill
    output logic                 o_busy
);

  localparam int unsigned DL = SPM_RD_LAT;
  localparam int unsigned SUB_BY = SUB_BITS / 8;  // bytes per poison granule
  localparam int unsigned OP_W = 1 + 1 + PW + 3 * JW + OB + 1 + 1 + 1;

  if (DL < 2) begin : g_bad_lat
    $error("ri_awin_wpipe: SPM_RD_LAT must be at least 2");
  end
  if (WB % SUB_BITS != 0) begin : g_bad_sub
    $error("ri_awin_wpipe: the scratchpad word must hold whole poison granules");
  end

  // ---------------------------------------------------------------- delay line
  logic [  DL-1:0]           dl_valid_r;
  logic [  DL-1:0][OP_W-1:0] dl_op_r;
  logic [OP_W-1:0]           op_in;

  always_comb begin
    op_in = {
      i_op_rd,
      i_op_buf,
      i_op_pix,
      i_op_jlo,
      i_op_jmem,
      i_op_jhi,
      i_op_rot,
      i_op_oob,
      i_op_last,
      i_op_poison
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      dl_valid_r <= '0;
    end else begin
      dl_valid_r <= {dl_valid_r[DL-2:0], i_op_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      dl_op_r[0] <= op_in;
    end
    for (int k = 1; k < DL; k++) begin
      if (dl_valid_r[k-1]) begin
        dl_op_r[k] <= dl_op_r[k-1];
      end
    end
  end

  // ---------------------------------------------------------------- response merge
  logic                  m_valid;
  logic                  m_rd;
  logic                  m_buf;
  logic [   PW-1:0]      m_pix;
  logic [   JW-1:0]      m_jlo;
  logic [   JW-1:0]      m_jmem;
  logic [   JW-1:0]      m_jhi;
  logic [   OB-1:0]      m_rot;
  logic                  m_oob;
  logic                  m_last;
  logic                  m_pois;
  logic [ 2*WB-1:0]      dword;
  logic [   WB-1:0]      rword;  // byte i = response byte (i + rot) mod WBY
  logic [  WBY-1:0]      bpoison;  // per-byte poison of the response
  logic [2*WBY-1:0]      dpoison;
  logic [  WBY-1:0]      rpoison;
  logic [      7:0]      pad_lo;  // pad byte of even window positions
  logic [      7:0]      pad_hi;  // pad byte of odd window positions (BF16 high byte)
  logic [   WC-1:0]      we_nxt;
  logic [   WC-1:0][7:0] data_nxt;
  logic [   WC-1:0]      poison_nxt;

  always_comb begin
    m_valid                                                                  = dl_valid_r[DL-1];
    {m_rd, m_buf, m_pix, m_jlo, m_jmem, m_jhi, m_rot, m_oob, m_last, m_pois} = dl_op_r[DL-1];
    for (int i = 0; i < WBY; i++) begin
      bpoison[i] = i_rsp_poison[i/SUB_BY];
    end
    dword   = {i_rsp_data, i_rsp_data};
    rword   = dword[32'(m_rot)*8+:WB];
    dpoison = {bpoison, bpoison};
    rpoison = dpoison[32'(m_rot)+:WBY];
    pad_lo  = m_oob ? i_pad[7:0] : 8'h00;
    pad_hi  = m_oob ? (i_bf16 ? i_pad[15:8] : i_pad[7:0]) : 8'h00;
  end

  always_comb begin
    for (int j = 0; j < WC; j++) begin
      we_nxt[j] = (JW'(j) >= m_jlo) && (JW'(j) < m_jhi);
      if (m_rd && (JW'(j) < m_jmem)) begin
        data_nxt[j]   = rword[(j%WBY)*8+:8];
        poison_nxt[j] = rpoison[j%WBY] || m_pois;
      end else begin
        data_nxt[j]   = (j % 2 == 1) ? pad_hi : pad_lo;
        poison_nxt[j] = m_pois;
      end
    end
  end

  // ---------------------------------------------------------------- write bus register
  logic               wr_valid_r;
  logic               wr_buf_r;
  logic [PW-1:0]      wr_pix_r;
  logic [WC-1:0]      wr_we_r;
  logic [WC-1:0][7:0] wr_data_r;
  logic [WC-1:0]      wr_poison_r;
  logic               wr_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= m_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (m_valid) begin
      wr_buf_r    <= m_buf;
      wr_pix_r    <= m_pix;
      wr_we_r     <= we_nxt;
      wr_data_r   <= data_nxt;
      wr_poison_r <= poison_nxt;
      wr_last_r   <= m_last;
    end
  end

  always_comb begin
    o_wr_valid  = wr_valid_r;
    o_wr_buf    = wr_buf_r;
    o_wr_pix    = wr_pix_r;
    o_wr_we     = wr_we_r;
    o_wr_data   = wr_data_r;
    o_wr_poison = wr_poison_r;
    o_wr_last   = wr_last_r;
    o_busy      = (dl_valid_r != '0) || wr_valid_r;
  end

  // ---------------------------------------------------------------- assertions
`ifndef SYNTHESIS
  // An operation with a read meets its response at the end of the delay line. A
  // response without an operation is legal only after a flush dropped the operation.
  a_rsp_for_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_valid && m_rd |-> i_rsp_valid);
  a_op_for_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_valid && !m_rd |-> !i_rsp_valid);
`endif

endmodule
