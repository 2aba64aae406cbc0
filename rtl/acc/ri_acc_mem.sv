// ri_acc_mem: accumulator storage, two banks of acc_entries(CFG) entries. Each bank is
// ACC_ROWS ri_ram_1r1w macros (one per accumulator row, NUM_LANES words of 40 bits wide),
// so one access reads or writes a whole entry. The read port of a bank serves either the
// read-modify-write pipeline or the drain port: the bank barrier guarantees that the two
// never address the same bank in one cycle (asserted). Writes come only from the
// read-modify-write pipeline, with one write enable per row macro.
// Latency: read data one cycle after the read enable (RAM output, not registered here);
// a read of the entry written in the same cycle returns the old entry.
module ri_acc_mem
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_VISION,
    localparam int unsigned L      = CFG.NUM_LANES,
    localparam int unsigned E      = acc_entries(CFG),
    localparam int unsigned EW     = acc_entry_w(CFG),
    localparam int unsigned CODE_W = ACC_DW + 1 + ACC_CHK
) (
    input  logic                                                      i_clk,
    // read-modify-write read
    input  logic                                                      i_upd_re,
    input  logic                                                      i_upd_bank,
    input  logic [      EW-1:0]                                       i_upd_entry,
    // drain read
    input  logic                                                      i_drn_re,
    input  logic                                                      i_drn_bank,
    input  logic [      EW-1:0]                                       i_drn_entry,
    // read data of each bank, one cycle after its read
    output logic [         1:0][ACC_ROWS-1:0][     L-1:0][CODE_W-1:0] o_rdata,
    // write (read-modify-write write stage)
    input  logic [ACC_ROWS-1:0]                                       i_we,         // per row
    input  logic                                                      i_wbank,
    input  logic [      EW-1:0]                                       i_wentry,
    input  logic [ACC_ROWS-1:0][       L-1:0][CODE_W-1:0]             i_wdata
);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                re;
    logic [      EW-1:0] raddr;
    logic [ACC_ROWS-1:0] we;

    // The update pipeline and the drain never read the same bank in one cycle.
    always_comb begin
      re    = 1'b0;
      raddr = i_drn_entry;
      if (i_upd_re && (i_upd_bank == 1'(b))) begin
        re    = 1'b1;
        raddr = i_upd_entry;
      end else if (i_drn_re && (i_drn_bank == 1'(b))) begin
        re = 1'b1;
      end
    end
    assign we = (i_wbank == 1'(b)) ? i_we : '0;

    for (genvar r = 0; r < ACC_ROWS; r++) begin : g_row
      ri_ram_1r1w #(
          .WIDTH(L * CODE_W),
          .DEPTH(E)
      ) u_ram (
          .i_clk  (i_clk),
          .i_re   (re),
          .i_raddr(raddr),
          .o_rdata(o_rdata[b][r]),
          .i_we   (we[r]),
          .i_waddr(i_wentry),
          .i_wdata(i_wdata[r])
      );
    end
  end

  // ------------------------------------------------------------ parameter checks
  if ((E & (E - 1)) != 0 || E < 2) begin : g_bad_depth
    $error("ri_acc_mem: entries per bank must be a power of two >= 2");
  end

`ifndef SYNTHESIS
  a_read_conflict :
  assert property (@(posedge i_clk) !(i_upd_re && i_drn_re && (i_upd_bank == i_drn_bank)))
  else $error("ri_acc_mem: update and drain read the same bank in one cycle");
`endif

endmodule
