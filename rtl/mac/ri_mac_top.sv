// ri_mac_top: NUM_SLOTS x NUM_LANES multiply array in MAC_LAT (3) pipeline stages.
// INT8: one signed 8x8 product per cell, sign-extended into the 32-bit product field.
// Stage 1 registers the operands (one weight register per slot, one activation register
// per cell), stage 2 the 16-bit products, stage 3 the outputs. Inputs of cycle t appear
// at the outputs in cycle t + MAC_LAT; there is no handshake and no stall. Empty slots
// are operand-gated (no register of the slot is loaded) and give a zero, unpoisoned
// product. A product is poisoned when its weight or its activation is.
// BF16 (one MAC per four cells) is not implemented: i_dtype must be INT8 and the upper
// weight byte is ignored; the command processor rejects BF16 commands.
module ri_mac_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned L = CFG.NUM_LANES
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // operands (t0 + AWIN_SEL_LAT)
    input  logic                      i_valid,
    /* verilator lint_off UNUSED */  // BF16 mode is not implemented; checked by an assertion
    input  logic                      i_dtype,
    /* verilator lint_on UNUSED */
    input  logic [S-1:0]              i_slot_valid,
    /* verilator lint_off UNUSED */  // bits [15:8] carry BF16 weights only
    input  logic [S-1:0][ 15:0]       i_wt,
    /* verilator lint_on UNUSED */
    input  logic [S-1:0]              i_wpoison,
    input  logic [S-1:0][L-1:0][ 7:0] i_act,
    input  logic [S-1:0][L-1:0]       i_act_poison,
    // products (t0 + AWIN_SEL_LAT + MAC_LAT)
    output logic                      o_valid,
    output logic [S-1:0][L-1:0][31:0] o_prod,
    output logic [S-1:0][L-1:0]       o_prod_poison
);

  localparam int unsigned INT8_W = 8;
  localparam int unsigned STAGES = 3;

  // ---------------------------------------------------------------- parameter checks
  if (MAC_LAT != STAGES) begin : g_bad_lat
    $error("ri_mac_top: MAC_LAT must equal the three pipeline stages of the array");
  end
  if (S < 1 || L < 1) begin : g_bad_size
    $error("ri_mac_top: NUM_SLOTS and NUM_LANES must be at least 1");
  end

  // ---------------------------------------------------------------- valid pipeline
  // valid_r[k] and slot_v_r[k] describe the operands held in stage k + 1.
  logic [STAGES-1:0]        valid_r;
  logic [STAGES-1:0][S-1:0] slot_v_r;
  logic [     S-1:0]        slot_ld;

  always_comb begin
    slot_ld = i_valid ? i_slot_valid : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      slot_v_r <= '0;
    end else begin
      valid_r  <= {valid_r[STAGES-2:0], i_valid};
      slot_v_r <= {slot_v_r[STAGES-2:0], slot_ld};
    end
  end

  always_comb begin
    o_valid = valid_r[STAGES-1];
  end

  // ---------------------------------------------------------------- slots and cells
  for (genvar s = 0; s < S; s++) begin : g_slot
    logic [INT8_W-1:0] wt_r;
    logic              wpoison_r;

    // Stage-1 weight register of the slot, shared by its NUM_LANES cells.
    always_ff @(posedge i_clk) begin
      if (slot_ld[s]) begin
        wt_r      <= i_wt[s][INT8_W-1:0];
        wpoison_r <= i_wpoison[s];
      end
    end

    for (genvar p = 0; p < L; p++) begin : g_lane
      ri_mac_cell u_cell (
          .i_clk       (i_clk),
          .i_ld_op     (slot_ld[s]),
          .i_ld_prod   (slot_v_r[0][s]),
          .i_ld_out    (slot_v_r[1][s]),
          .i_out_valid (slot_v_r[2][s]),
          .i_act       (i_act[s][p]),
          .i_act_poison(i_act_poison[s][p]),
          .i_wt_r      (wt_r),
          .i_wpoison_r (wpoison_r),
          .o_prod      (o_prod[s][p]),
          .o_poison    (o_prod_poison[s][p])
      );
    end
  end

  // ---------------------------------------------------------------- assertions
`ifndef SYNTHESIS
  // Products leave exactly MAC_LAT cycles after their operands, in order.
  a_valid_lat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##3 o_valid);
  a_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##3 !o_valid);
  // Slot valid bits are only meaningful with i_valid.
  a_slot_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_slot_valid != '0) |-> i_valid);
  // Only INT8 is implemented in this release.
  a_int8_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_dtype == DT_INT8));
  // An empty slot gives a zero, unpoisoned product in every lane.
  for (genvar s = 0; s < S; s++) begin : g_chk_slot
    a_empty_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !slot_v_r[STAGES-1][s] |-> (o_prod[s] == '0) && (o_prod_poison[s] == '0));
  end
`endif

endmodule
