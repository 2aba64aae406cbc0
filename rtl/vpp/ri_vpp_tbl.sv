// ri_vpp_tbl: the PWL activation table registers (64 entries of breakpoint, slope and
// offset) with one comparison key per breakpoint. Words from the parameter reader are
// written at arrival: sub-word s of a word is entry i_wr_idx + s when that index is in
// 0..63 (a table word may start or end outside the table). The key of entry j makes the
// segment compare a signed comparison against the lane value's key, for either format:
//   INT8 output: the INT16 breakpoint saturated to -129..128 (the INT8 value cannot
//                tell those apart from anything further out);
//   BF16 or FP8 output (i_bf16; an FP8 lane value is compared as its BF16 decode):
//                the BF16 value as a signed integer of its magnitude with its sign
//                (-0 = +0 = 0, a subnormal reads as zero, order by value); a NaN
//                breakpoint compares above every lane value (bp <= y never holds).
// Parity (FIFO ID 19, data field only): each entry stores one even-parity bit over its
// key, slope and offset, computed at the write (inverted for the lowest entry written in
// a cycle of i_flip). The check runs on the stored entries and is registered (tbl_perr_r);
// o_poison is set while any entry fails it, and when any table word arrived poisoned since
// the last i_clear. o_perr reports a failing table once per load, at the first row that
// uses it (i_use). Latency: a write is visible the next cycle, its parity check the cycle
// after (no row uses the table within two cycles of a write, asserted). No handshake.
module ri_vpp_tbl
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG  = CFG_VISION,
    localparam int unsigned WB   = CFG.WORD_BITS,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned NE   = PWL_ENTRIES,
    localparam int unsigned KW   = 17
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,      // a table load starts
    input  logic                    i_bf16,       // BF16 entries (BF16 or FP8 output)
    // table words from the parameter reader
    input  logic                    i_wr,
    input  logic [     7:0]         i_wr_idx,     // entry of sub-word 0 (signed)
    input  logic [  WB-1:0]         i_wr_data,
    input  logic [NSUB-1:0]         i_wr_poison,
    output logic                    o_store,      // a table entry is written (FIFO ID 19)
    input  logic                    i_flip,       // ... with its parity inverted
    input  logic                    i_use,        // a row using the table is issued
    output logic                    o_perr,       // the table fails parity (once per load)
    // table contents
    output logic [  NE-1:0][KW-1:0] o_key,        // entry 0's key is unused
    output logic [  NE-1:0][  15:0] o_slope,
    output logic [  NE-1:0][  15:0] o_offset,
    output logic                    o_poison
);

  logic     [  NE-1:0][  15:0] slope_r;
  logic     [  NE-1:0][  15:0] offset_r;
  logic     [  NE-1:0][KW-1:0] key_r;
  logic     [  NE-1:0]         par_r;  // even parity over key, slope and offset
  logic                        pois_r;
  logic                        tbl_perr_r;  // a stored entry fails its parity check
  logic                        rep_r;  // the failing table was reported
  pwl_ent_t [NSUB-1:0]         wr_ent;
  logic     [NSUB-1:0]         wr_in;  // sub-word s lands in the table
  logic     [NSUB-1:0]         wr_flip;  // sub-word s is stored with inverted parity
  logic     [NSUB-1:0][KW-1:0] wr_key;

  // Comparison key of one breakpoint.
  function automatic logic [KW-1:0] bp_key(input logic [15:0] bp, input logic bf16);
    logic [KW-1:0] k;
    if (bf16) begin
      if (bp[14:7] == 8'hFF && bp[6:0] != '0) begin
        k = KW'(17'h08000);  // NaN: above every value
      end else if (bp[14:7] == 8'h00) begin
        k = '0;  // zero or subnormal (read as zero)
      end else if (bp[15]) begin
        k = KW'(0) - KW'(bp[14:0]);
      end else begin
        k = KW'(bp[14:0]);
      end
    end else begin
      if ($signed(bp) > 16'sd128) begin
        k = KW'(128);
      end else if ($signed(bp) < -16'sd129) begin
        k = KW'(-129);
      end else begin
        k = KW'($signed(bp));
      end
    end
    return k;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the reserved bytes of each entry
  assign wr_ent = i_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sub-words inside the table; the injection flips the lowest one of the cycle.
  always_comb begin
    for (int unsigned s = 0; s < NSUB; s++) begin
      wr_in[s]  = i_wr && ((i_wr_idx + 8'(s)) < 8'(NE));
      wr_key[s] = bp_key(wr_ent[s].bp, i_bf16);
    end
  end

  always_comb begin
    wr_flip = '0;
    for (int unsigned s = 0; s < NSUB; s++) begin
      wr_flip[s] = i_flip && wr_in[s] && ((wr_in & ((NSUB'(1) << s) - NSUB'(1))) == '0);
    end
  end
  assign o_store = |wr_in;

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < NE; e++) begin
      for (int unsigned s = 0; s < NSUB; s++) begin
        if (i_wr && (i_wr_idx + 8'(s) == 8'(e))) begin
          slope_r[e]  <= wr_ent[s].slope;
          offset_r[e] <= wr_ent[s].offset;
          key_r[e]    <= wr_key[s];
          par_r[e]    <= ^{wr_key[s], wr_ent[s].slope, wr_ent[s].offset} ^ wr_flip[s];
        end
      end
    end
  end

  // Parity check of the stored table, registered: the 64 checks and their OR are a stage
  // of their own, off the row issue path.
  logic [NE-1:0] ent_perr;

  always_comb begin
    for (int unsigned e = 0; e < NE; e++) begin
      ent_perr[e] = ^{key_r[e], slope_r[e], offset_r[e], par_r[e]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_perr_r <= 1'b0;
      rep_r      <= 1'b0;
    end else begin
      tbl_perr_r <= |ent_perr;
      if (i_clear) begin
        rep_r <= 1'b0;
      end else if (o_perr) begin
        rep_r <= 1'b1;
      end
    end
  end
  assign o_perr = i_use && tbl_perr_r && !rep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pois_r <= 1'b0;
    end else if (i_clear) begin
      pois_r <= 1'b0;
    end else if (i_wr) begin
      for (int unsigned s = 0; s < NSUB; s++) begin
        if (i_wr_poison[s] && (i_wr_idx + 8'(s)) < 8'(NE)) begin
          pois_r <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NE; e++) begin
      o_key[e]    = key_r[e];
      o_slope[e]  = slope_r[e];
      o_offset[e] = offset_r[e];
    end
  end
  assign o_poison = pois_r || tbl_perr_r;

  // ------------------------------------------------------------ parameter checks
  if ($bits(pwl_ent_t) != SUB_BITS) begin : g_bad_ent
    $error("ri_vpp_tbl: a table entry must be one 64-bit sub-word");
  end

`ifndef SYNTHESIS
  a_wr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_wr))
  else $error("ri_vpp_tbl: write strobe unknown");
  a_use_after_load :  // the registered parity check covers every write before a use
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_use |-> !i_wr && !$past(i_wr))
  else $error("ri_vpp_tbl: a row used the table within two cycles of a table write");
`endif

endmodule
