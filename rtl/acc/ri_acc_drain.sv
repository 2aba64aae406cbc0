// ri_acc_drain: accumulator drain path of one lane slice. A request (bank, physical
// entry: e + E/2 for the sums of an INT4 bank) in cycle t reads the entry's RAMs in t (the
// caller addresses them and looks up the entry's row valid bits, i_ev); the RAM output of
// the entry's half is registered in t + 1, SECDED-decoded and registered again in t + 2,
// and presented on o_drain_* in t + ACC_DRAIN_LAT (3). A row whose valid bit is clear
// (never written since allocation) returns zero, unpoisoned, and reports no error. An
// uncorrectable word is returned poisoned. The drained bank is full, so no write can be
// in flight to it and no forwarding is needed (the read-modify-write pipeline asserts the
// barrier). No handshake: one request per cycle may be issued. The entry-wide registers
// run on clocks gated by their stage valid (ri_clk_gate).
module ri_acc_drain
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_VISION,
    localparam int unsigned L      = CFG.NUM_LANES,
    localparam int unsigned R      = ACC_ROWS,
    localparam int unsigned E      = acc_entries(CFG),
    localparam int unsigned EW     = acc_entry_w(CFG),
    localparam int unsigned CODE_W = ACC_DW + 1 + ACC_CHK,
    localparam int unsigned NW     = R * CFG.NUM_LANES,
    localparam int unsigned CNT_W  = $clog2(NW + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,  // clock-gate test enable
    input logic i_flush,
    // request (cycle t)
    input logic i_drain_valid,
    input logic i_drain_bank,
    input logic [EW-1:0] i_drain_entry,
    input logic [R-1:0] i_ev,  // row valid bits
    // storage (read in cycle t by the caller)
    input logic [1:0][1:0][R-1:0][L-1:0][CODE_W-1:0] i_rdata,  // [bank][half]
    // response (cycle t + 3)
    output logic o_drain_valid,
    output logic [R-1:0][L-1:0][31:0] o_drain_data,
    output logic [R-1:0][L-1:0] o_drain_poison,
    // read errors (cycle t + 2)
    output logic [CNT_W-1:0] o_ce_cnt,
    output logic o_ue,
    output logic [7:0] o_ue_idx,
    output logic [ACC_CHK-1:0] o_ue_syn,
    output logic o_ue_bank,
    output logic [EW-1:0] o_ue_entry,
    output logic o_busy
);

  localparam int unsigned PW = ACC_DW + 1;

  // Stage valids (control) and the request fields (datapath) per stage.
  logic [  2:0]                     v_r;  // [0]: t+1, [1]: t+2, [2]: t+3 (output)
  logic [  1:0]                     bank_r;  // [0]: t+1, [1]: t+2
  logic [  1:0][EW-1:0]             entry_r;
  logic [  1:0][ R-1:0]             ev_r;  // row valid bits sampled at the request
  logic [R-1:0][ L-1:0][CODE_W-1:0] rdq_r;
  logic [R-1:0][ L-1:0][    PW-1:0] dec_word;
  logic [R-1:0][ L-1:0][    PW-1:0] out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_r <= '0;
    end else begin
      v_r[0] <= i_drain_valid && !i_flush;
      v_r[1] <= v_r[0] && !i_flush;
      v_r[2] <= v_r[1] && !i_flush;
    end
  end

  // t + 1: the RAM output of the requested bank is registered before decode.
  always_ff @(posedge i_clk) begin
    if (i_drain_valid) begin
      bank_r[0]  <= i_drain_bank;
      entry_r[0] <= i_drain_entry;
      ev_r[0]    <= i_ev;
    end
    if (v_r[0]) begin
      bank_r[1]  <= bank_r[0];
      entry_r[1] <= entry_r[0];
      ev_r[1]    <= ev_r[0];
    end
  end

  // The entry-wide registers load only for a drain in their stage: clock-gated.
  logic rdq_gclk;
  ri_clk_gate u_cg_rdq (
      .i_clk    (i_clk),
      .i_en     (v_r[0]),
      .i_test_en(i_test_en),
      .o_gclk   (rdq_gclk)
  );

  always_ff @(posedge rdq_gclk) begin
    if (v_r[0]) begin
      rdq_r <= i_rdata[bank_r[0]][entry_r[0][EW-1]];
    end
  end

  // t + 2: decode and correct; a row never written drains as zero.
  ri_acc_ecc_dec #(
      .CFG(CFG)
  ) u_dec (
      .i_en    (v_r[1] ? ev_r[1] : '0),
      .i_code  (rdq_r),
      .o_word  (dec_word),
      .o_ce_cnt(o_ce_cnt),
      .o_ue    (o_ue),
      .o_ue_idx(o_ue_idx),
      .o_ue_syn(o_ue_syn)
  );
  assign o_ue_bank  = bank_r[1];
  assign o_ue_entry = entry_r[1];

  logic out_gclk;
  ri_clk_gate u_cg_out (
      .i_clk    (i_clk),
      .i_en     (v_r[1]),
      .i_test_en(i_test_en),
      .o_gclk   (out_gclk)
  );

  always_ff @(posedge out_gclk) begin
    if (v_r[1]) begin
      for (int unsigned r = 0; r < R; r++) begin
        out_r[r] <= ev_r[1][r] ? dec_word[r] : '0;
      end
    end
  end

  // t + 3: response.
  assign o_drain_valid = v_r[2];
  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        o_drain_data[r][p]   = out_r[r][p][ACC_DW-1:0];
        o_drain_poison[r][p] = out_r[r][p][ACC_DW];
      end
    end
  end
  assign o_busy = |v_r;

  // ------------------------------------------------------------ parameter checks
  if (ACC_DRAIN_LAT != 3) begin : g_bad_lat
    $error("ri_acc_drain: the drain path is built for ACC_DRAIN_LAT = 3");
  end

`ifndef SYNTHESIS
  a_drain_lat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_drain_valid |-> ##ACC_DRAIN_LAT (o_drain_valid || $past(
      i_flush, 1
  ) || $past(
      i_flush, 2
  )))
  else $error("ri_acc_drain: response missing ACC_DRAIN_LAT cycles after the request");
  a_entry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drain_valid |-> (32'(i_drain_entry) < E))
  else $error("ri_acc_drain: entry %0d beyond the bank", i_drain_entry);
`endif

endmodule
