// ri_dma_rowgen: 3-D address walk of one DMA task (planes x rows) producing one row
// descriptor per cycle: external and scratchpad start addresses, length and the number
// of external beats and scratchpad words that cover the row.
// i_start (one cycle, with the task's start addresses; the other task fields stable from
// the next cycle until the task ends) loads plane 0, row 0. Output handshake o_row_valid/i_row_ready; o_row is a function of registers plus
// one short add. i_stop (abort) ends the walk at once; o_busy is high while rows remain.
// Address arithmetic wraps modulo the address width (strides are unsigned).
module ri_dma_rowgen
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned NBY = CFG.WORD_BITS / 8,
    localparam int unsigned BW = $clog2(NBY)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // task control
    input  logic                   i_start,
    input  logic      [AXI_AW-1:0] i_start_ext,  // external start address, with i_start
    input  logic      [SPM_AW-1:0] i_start_spm,  // scratchpad start address, with i_start
    input  dma_task_t              i_task,
    input  logic                   i_stop,
    output logic                   o_busy,
    // row stream
    output logic                   o_row_valid,
    input  logic                   i_row_ready,
    output dma_row_t               o_row
);

  logic              busy_r;
  logic              busy_nxt;
  logic [      15:0] row_idx_r;
  logic [      15:0] row_idx_nxt;
  logic [      15:0] plane_idx_r;
  logic [      15:0] plane_idx_nxt;
  logic [AXI_AW-1:0] row_ext_r;
  logic [AXI_AW-1:0] row_ext_nxt;
  logic [AXI_AW-1:0] plane_ext_r;
  logic [AXI_AW-1:0] plane_ext_nxt;
  logic [SPM_AW-1:0] row_spm_r;
  logic [SPM_AW-1:0] row_spm_nxt;
  logic [SPM_AW-1:0] plane_spm_r;
  logic [SPM_AW-1:0] plane_spm_nxt;

  logic              row_fire;
  logic              last_row_of_plane;
  logic              last_plane;
  logic [AXI_AW-1:0] next_plane_ext;
  logic [SPM_AW-1:0] next_plane_spm;

  assign row_fire          = o_row_valid && i_row_ready;
  assign last_row_of_plane = (row_idx_r == i_task.rows - 16'd1);
  assign last_plane        = (plane_idx_r == i_task.planes - 16'd1);
  assign next_plane_ext    = plane_ext_r + AXI_AW'(i_task.ext_plane_stride);
  assign next_plane_spm    = plane_spm_r + i_task.spm_plane_stride;

  // ---------------------------------------------------------------- row descriptor
  always_comb begin
    o_row = '0;
    o_row.ext_addr = row_ext_r;
    o_row.spm_addr = row_spm_r;
    o_row.bytes = i_task.row_bytes;
    o_row.ext_beats = BEATW'((BEATW'(row_ext_r[BW-1:0]) + BEATW'(i_task.row_bytes)
                      + BEATW'(NBY - 1)) >> BW);
    o_row.spm_words = BEATW'((BEATW'(row_spm_r[BW-1:0]) + BEATW'(i_task.row_bytes)
                      + BEATW'(NBY - 1)) >> BW);
    o_row.last = last_row_of_plane && last_plane;
  end

  assign o_row_valid = busy_r && !i_stop;
  assign o_busy      = busy_r;

  logic unused_dir;
  // the direction is the top's business; the start addresses come with i_start
  assign unused_dir = ^{i_task.dir, i_task.ext_addr, i_task.spm_addr};

  // ---------------------------------------------------------------- walk state
  always_comb begin
    busy_nxt = busy_r;
    if (i_start) begin
      busy_nxt = 1'b1;
    end else if (i_stop || (row_fire && o_row.last)) begin
      busy_nxt = 1'b0;
    end
  end

  always_comb begin
    row_idx_nxt   = row_idx_r;
    plane_idx_nxt = plane_idx_r;
    row_ext_nxt   = row_ext_r;
    plane_ext_nxt = plane_ext_r;
    row_spm_nxt   = row_spm_r;
    plane_spm_nxt = plane_spm_r;
    if (i_start) begin
      row_idx_nxt   = '0;
      plane_idx_nxt = '0;
      row_ext_nxt   = i_start_ext;
      plane_ext_nxt = i_start_ext;
      row_spm_nxt   = i_start_spm;
      plane_spm_nxt = i_start_spm;
    end else if (row_fire && last_row_of_plane) begin
      row_idx_nxt   = '0;
      plane_idx_nxt = plane_idx_r + 16'd1;
      row_ext_nxt   = next_plane_ext;
      plane_ext_nxt = next_plane_ext;
      row_spm_nxt   = next_plane_spm;
      plane_spm_nxt = next_plane_spm;
    end else if (row_fire) begin
      row_idx_nxt = row_idx_r + 16'd1;
      row_ext_nxt = row_ext_r + AXI_AW'(i_task.ext_row_stride);
      row_spm_nxt = row_spm_r + i_task.spm_row_stride;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  // Walk registers only matter while busy; loaded at i_start.
  always_ff @(posedge i_clk) begin
    if (i_start || row_fire) begin
      row_idx_r   <= row_idx_nxt;
      plane_idx_r <= plane_idx_nxt;
      row_ext_r   <= row_ext_nxt;
      plane_ext_r <= plane_ext_nxt;
      row_spm_r   <= row_spm_nxt;
      plane_spm_r <= plane_spm_nxt;
    end
  end

`ifndef SYNTHESIS
  a_row_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_valid && !i_row_ready |=> (o_row_valid && $stable(
      o_row
  )) || i_stop);
  a_no_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_task_sizes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |=> (i_task.rows != 16'd0) && (i_task.planes != 16'd0)
                && (i_task.row_bytes != 16'd0));
`endif

endmodule
