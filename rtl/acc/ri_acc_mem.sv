// ri_acc_mem: accumulator storage, two banks of acc_entries(CFG) entries. Each bank row
// is two ri_ram_1r1w macros of E/2 entries (NUM_LANES words of 40 bits wide), the lower
// half (physical entries 0 .. E/2-1) and the upper half (E/2 .. E-1), each with its own
// read and write port: an INT8 or BF16 layer uses them as one RAM of E entries (the
// entry's top bit selects the half), an INT4 layer keeps the partials of logical entry e
// in the lower half and its running sums in the upper half at the same index, so a fold
// reads and writes the sums while other groups read and write partials. Reads: the
// update pipeline (physical entry), the INT4 sum read (upper half) and the drain port
// (physical entry); the bank barrier keeps the drain off the bank the update path uses
// and INT4 partials off the upper half (asserted). Writes: the partial write stage
// (physical entry, one enable per row) and the sum write stage (upper half).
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
    localparam int unsigned HW     = EW - 1,
    localparam int unsigned CODE_W = ACC_DW + 1 + ACC_CHK
) (
    input  logic                                                        i_clk,
    // reset: assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                                        i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    // read-modify-write read (physical entry)
    input  logic                                                        i_upd_re,
    input  logic                                                        i_upd_bank,
    input  logic [      EW-1:0]                                         i_upd_entry,
    // INT4 sum read (upper half)
    input  logic                                                        i_sum_re,
    input  logic                                                        i_sum_bank,
    input  logic [      HW-1:0]                                         i_sum_entry,
    // drain read (physical entry)
    input  logic                                                        i_drn_re,
    input  logic                                                        i_drn_bank,
    input  logic [      EW-1:0]                                         i_drn_entry,
    // read data of each bank and half, one cycle after its read
    output logic [         1:0][  1:0][ACC_ROWS-1:0][L-1:0][CODE_W-1:0] o_rdata,
    // partial write (physical entry)
    input  logic [ACC_ROWS-1:0]                                         i_we,
    input  logic                                                        i_wbank,
    input  logic [      EW-1:0]                                         i_wentry,
    input  logic [ACC_ROWS-1:0][L-1:0][  CODE_W-1:0]                    i_wdata,
    // sum write (upper half)
    input  logic [ACC_ROWS-1:0]                                         i_swe,
    input  logic                                                        i_sbank,
    input  logic [      HW-1:0]                                         i_sentry,
    input  logic [ACC_ROWS-1:0][L-1:0][  CODE_W-1:0]                    i_swdata
);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar h = 0; h < 2; h++) begin : g_half
      logic                re;
      logic [      HW-1:0] raddr;
      logic [ACC_ROWS-1:0] we;
      logic [      HW-1:0] waddr;
      logic                sum_w;  // the sum write port writes this half

      // One reader per half and cycle (asserted below): the update pipeline, the INT4
      // sum read (upper half only) or the drain.
      always_comb begin
        re    = 1'b0;
        raddr = i_drn_entry[HW-1:0];
        if (i_upd_re && (i_upd_bank == 1'(b)) && (i_upd_entry[EW-1] == 1'(h))) begin
          re    = 1'b1;
          raddr = i_upd_entry[HW-1:0];
        end else if ((h == 1) && i_sum_re && (i_sum_bank == 1'(b))) begin
          re    = 1'b1;
          raddr = i_sum_entry;
        end else if (i_drn_re && (i_drn_bank == 1'(b)) && (i_drn_entry[EW-1] == 1'(h))) begin
          re = 1'b1;
        end
      end

      assign sum_w = (h == 1) && (i_sbank == 1'(b)) && (i_swe != '0);
      assign we    = sum_w ? i_swe : ((i_wbank == 1'(b)) && (i_wentry[EW-1] == 1'(h))) ? i_we : '0;
      assign waddr = sum_w ? i_sentry : i_wentry[HW-1:0];

      for (genvar r = 0; r < ACC_ROWS; r++) begin : g_row
        ri_ram_1r1w #(
            .WIDTH      (L * CODE_W),
            .DEPTH      (E / 2),
            .FORCE_MACRO(L * CODE_W * E > 4096)  // macros wherever the whole row had them
        ) u_ram (
            .i_clk  (i_clk),
            .i_re   (re),
            .i_raddr(raddr),
            .o_rdata(o_rdata[b][h][r]),
            .i_we   (we[r]),
            .i_waddr(waddr),
            .i_wdata(sum_w ? i_swdata[r] : i_wdata[r])
        );
      end

`ifndef SYNTHESIS
      a_read_conflict :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) ($countones(
          {i_upd_re && (i_upd_bank == 1'(b)) && (i_upd_entry[EW-1] == 1'(h)),
                     (h == 1) && i_sum_re && (i_sum_bank == 1'(b)),
                     i_drn_re && (i_drn_bank == 1'(b)) && (i_drn_entry[EW-1] == 1'(h))}
      ) <= 1))
      else $error("ri_acc_mem: two reads of bank %0d half %0d in one cycle", b, h);
      a_write_conflict :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(sum_w && (i_we != '0) && (i_wbank == 1'(b)) && (i_wentry[EW-1] == 1'(h))))
      else $error("ri_acc_mem: partial and sum writes to bank %0d half %0d", b, h);
`endif
    end
  end

  // ------------------------------------------------------------ parameter checks
  if ((E & (E - 1)) != 0 || E < 4) begin : g_bad_depth
    $error("ri_acc_mem: entries per bank must be a power of two >= 4");
  end

`ifndef SYNTHESIS
  a_read_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_drn_re && ((i_upd_re && (i_upd_bank == i_drn_bank)) ||
                   (i_sum_re && (i_sum_bank == i_drn_bank)))))
  else $error("ri_acc_mem: update and drain read the same bank in one cycle");
`endif

endmodule
