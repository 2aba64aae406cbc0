// ri_fifo: synchronous FIFO, first-word fall-through, one push and one pop per cycle.
// o_pop_data shows the oldest entry whenever o_pop_valid is high (read from flops, no
// RAM latency). o_push_ready is low only when DEPTH entries are held; a push and a pop
// in the same cycle are both taken at any fill level that allows each.
// i_flush empties the FIFO in one cycle and takes priority over a push in that cycle.
// PARITY=1 stores one even-parity bit per entry; o_parity_err is high in the cycle an
// entry whose data and parity disagree is popped (combinational from the entry).
// Handshakes: valid/ready on push and pop. Latency: push to o_pop_valid one cycle.
module ri_fifo #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 4,
    parameter  bit          PARITY = 1'b0,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,         // clock
    input  logic             i_rst_n,       // synchronous reset, active low
    input  logic             i_flush,       // drop every entry
    // push side
    input  logic             i_push_valid,  // entry offered
    output logic             o_push_ready,  // space available
    input  logic [WIDTH-1:0] i_push_data,   // entry
    // pop side
    output logic             o_pop_valid,   // oldest entry available
    input  logic             i_pop_ready,   // consumer takes the oldest entry
    output logic [WIDTH-1:0] o_pop_data,    // oldest entry
    // status
    output logic [CNT_W-1:0] o_count,       // entries held
    output logic             o_parity_err   // popped entry failed its parity check
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned ENTRY_W = WIDTH + (PARITY ? 1 : 0);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  logic [ENTRY_W-1:0] mem_r      [DEPTH];
  logic [ENTRY_W-1:0] push_entry;
  logic [ENTRY_W-1:0] pop_entry;
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [  CNT_W-1:0] count_r;
  logic [  CNT_W-1:0] count_nxt;
  logic               push_fire;
  logic               pop_fire;

  assign o_push_ready = (count_r != CNT_W'(DEPTH));
  assign o_pop_valid  = (count_r != '0);
  assign push_fire    = i_push_valid && o_push_ready && !i_flush;
  assign pop_fire     = o_pop_valid && i_pop_ready && !i_flush;
  assign o_count      = count_r;

  // ------------------------------------------------------------ pointers and count
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    if (i_flush) begin
      wr_ptr_nxt = '0;
    end else if (push_fire) begin
      wr_ptr_nxt = (wr_ptr_r == PTR_LAST) ? '0 : wr_ptr_r + 1'b1;
    end
  end

  always_comb begin
    rd_ptr_nxt = rd_ptr_r;
    if (i_flush) begin
      rd_ptr_nxt = '0;
    end else if (pop_fire) begin
      rd_ptr_nxt = (rd_ptr_r == PTR_LAST) ? '0 : rd_ptr_r + 1'b1;
    end
  end

  always_comb begin
    count_nxt = count_r;
    if (i_flush) begin
      count_nxt = '0;
    end else if (push_fire && !pop_fire) begin
      count_nxt = count_r + 1'b1;
    end else if (pop_fire && !push_fire) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // ------------------------------------------------------------ storage
  if (PARITY) begin : g_par
    assign push_entry   = {^i_push_data, i_push_data};
    assign o_parity_err = pop_fire && (^pop_entry);
  end else begin : g_nopar
    assign push_entry   = i_push_data;
    assign o_parity_err = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (push_fire) begin
      mem_r[wr_ptr_r] <= push_entry;
    end
  end

  assign pop_entry  = mem_r[rd_ptr_r];
  assign o_pop_data = pop_entry[WIDTH-1:0];

  // ------------------------------------------------------------ parameter checks
  if (WIDTH < 1) begin : g_width_check
    $error("ri_fifo: WIDTH must be at least 1");
  end
  if (DEPTH < 1) begin : g_depth_check
    $error("ri_fifo: DEPTH must be at least 1");
  end

`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_fire |-> count_r < CNT_W'(DEPTH))
  else $error("ri_fifo: push when full");
  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_fire |-> count_r != '0)
  else $error("ri_fifo: pop when empty");
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH)
  else $error("ri_fifo: count beyond depth");
  // Pointers and count agree: the distance from read to write pointer is the count.
  a_ptr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '0 || count_r == CNT_W'(DEPTH)) |-> wr_ptr_r == rd_ptr_r)
  else $error("ri_fifo: pointers disagree with count");
  a_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> count_r == '0)
  else $error("ri_fifo: flush left entries");
  a_pop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop_valid |-> !$isunknown(o_pop_data))
  else $error("ri_fifo: popped entry unknown");
`endif

endmodule
