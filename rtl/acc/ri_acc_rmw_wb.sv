// ri_acc_rmw_wb: write stage of the accumulator read-modify-write pipeline of one lane
// slice (ri_acc_rmw). Encodes every word the write stage leaves in its rows (SECDED over
// data and poison, ri_secded_enc), applies error injection to word 0 (row 0, lane 0) of
// the stored copy, drives the RAM write port and the valid-bit and full-flag strobes of
// the control, and keeps the last written code words for the forwarding at the RAM output
// stage (the write of the read cycle, which the RAM missed). The forwarded copies stay
// clean. Injection: with the fields armed for INJ_ACC (every write with i_inj_every, else
// once until disarmed) a sum write of row 0 (ri_acc_fold, i_srow0) takes it first, else a
// partial or INT8/BF16 write of row 0: one injection per cycle.
// Latency: the write port and o_wcode in the cycle of the write stage; o_wl_code one
// cycle later (registered, gated clock); o_inj_done one cycle after the injected write.
// No handshake.
module ri_acc_rmw_wb
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_VISION,
    localparam int unsigned L      = CFG.NUM_LANES,
    localparam int unsigned R      = ACC_ROWS,
    localparam int unsigned EW     = acc_entry_w(CFG),
    localparam int unsigned CODE_W = ACC_DW + 1 + ACC_CHK,
    localparam int unsigned PW     = ACC_DW + 1,
    localparam int unsigned NW     = R * CFG.NUM_LANES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,  // clock-gate test enable
    // register fields: error injection
    input logic i_inj_arm,
    input logic i_inj_every,
    input logic i_inj_acc,  // inj_target == INJ_ACC
    input logic [CODE_W-1:0] i_inj_mask,
    // write stage (ri_acc_rmw)
    input logic i_upd,  // the write stage writes rows of its entry
    input logic [R-1:0] i_ram,  // rows written to the RAM
    input logic i_gend,  // INT4 gend: the entry's partials become empty
    input logic i_full,  // the write completes its bank
    input logic i_bank,
    input logic [EW-1:0] i_entry,
    input logic [R-1:0][L-1:0][PW-1:0] i_val,  // value left in the rows ({poison, data})
    // clean code words for forwarding
    output logic [R-1:0][L-1:0][CODE_W-1:0] o_wcode,  // this cycle's write
    output logic [R-1:0][L-1:0][CODE_W-1:0] o_wl_code,  // last cycle's write
    // RAM write port and control strobes
    output logic [R-1:0] o_we,  // per accumulator row
    output logic o_wclr,  // INT4 gend: the entry's partials become empty
    output logic o_wbank,
    output logic [EW-1:0] o_wentry,
    output logic o_wfull,
    output logic [R-1:0][L-1:0][CODE_W-1:0] o_wdata,
    // injection into the sum write of the same cycle (ri_acc_fold)
    input logic i_srow0,
    output logic o_sinj,
    output logic o_inj_done
);

  // ------------------------------------------------------------ encode
  for (genvar w = 0; w < NW; w++) begin : g_enc
    logic [ACC_CHK-1:0] chk;
    ri_secded_enc #(
        .DW(PW)
    ) u_enc (
        .i_data (i_val[w/L][w%L]),
        .o_check(chk)
    );
    assign o_wcode[w/L][w%L] = {chk, i_val[w/L][w%L]};
  end

  // ------------------------------------------------------------ injection
  logic inj_used_r;  // single-shot injection already applied while armed
  logic inj_ok;
  logic inj_apply;
  logic inj_done_r;

  // Injection needs word 0 (row 0, lane 0) in the write: every INT8 write, a BF16 write
  // that updates row 0, an INT4 partial write with products in row 0 or a sum write of
  // row 0. A sum write (ri_acc_fold) takes it before a partial write of the same cycle:
  // one injection per cycle.
  assign inj_ok    = i_inj_arm && i_inj_acc && (i_inj_every || !inj_used_r);
  assign o_sinj    = i_srow0 && inj_ok;
  assign inj_apply = i_ram[0] && inj_ok && !i_srow0;

  // Injection flips bits of the stored code word of word 0 only; the forwarded copies
  // stay clean.
  always_comb begin
    o_wdata = o_wcode;
    if (inj_apply) begin
      o_wdata[0][0] = o_wcode[0][0] ^ i_inj_mask;
    end
  end
  assign o_we     = i_ram;
  assign o_wclr   = i_gend;
  assign o_wbank  = i_bank;
  assign o_wentry = i_entry;
  assign o_wfull  = i_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_used_r <= 1'b0;
      inj_done_r <= 1'b0;
    end else begin
      inj_done_r <= inj_apply || o_sinj;
      if (!i_inj_arm) begin
        inj_used_r <= 1'b0;
      end else if ((inj_apply || o_sinj) && !i_inj_every) begin
        inj_used_r <= 1'b1;
      end
    end
  end
  assign o_inj_done = inj_done_r;

  // ------------------------------------------------------------ last-write register
  logic                            wl_gclk;
  logic [R-1:0][L-1:0][CODE_W-1:0] wl_code_r;

  ri_clk_gate u_cg_wl (
      .i_clk    (i_clk),
      .i_en     (i_upd),
      .i_test_en(i_test_en),
      .o_gclk   (wl_gclk)
  );

  always_ff @(posedge wl_gclk) begin
    if (i_upd) begin
      wl_code_r <= o_wcode;
    end
  end
  assign o_wl_code = wl_code_r;

  // ------------------------------------------------------------ parameter checks
  if (CODE_W != 40) begin : g_bad_code
    $error("ri_acc_rmw_wb: accumulator code word is not 40 bits");
  end

`ifndef SYNTHESIS
  // Port contract: RAM rows are written only by an update that does not empty the entry.
  a_ram_upd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ram != '0) |-> (i_upd && !i_gend))
  else $error("ri_acc_rmw_wb: RAM write without an update, or with an emptying");
`endif

endmodule
