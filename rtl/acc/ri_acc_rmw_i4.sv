// ri_acc_rmw_i4: INT4 fold issue of one lane slice's read-modify-write pipeline
// (ri_acc_rmw): hands every INT4 group at stage 4 (WI), its fields and the presence of
// its partial rows, with its partials to the fold (ri_acc_fold). INT32 partials are the
// result register at stage 4. Binary32 partials are complete at stage 5 (WF): the rows
// with products on the FP32 adder output, the other rows the old values of stage U,
// delayed, with the write of a BF16 group one cycle ahead taken at stage 4 (the late
// forward of rows that group writes, i_m_lw). Presence bits follow the group from stage U.
// Latency: o_f4_* and o_p_int at stage 4, o_p_fp at stage 5, registered upstream or here.
// The binary32 hold registers run on a clock gated by a W4A16 gend group at U or WI.
// No handshake.
module ri_acc_rmw_i4
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_VISION,
    localparam int unsigned L   = CFG.NUM_LANES,
    localparam int unsigned R   = ACC_ROWS,
    localparam int unsigned EW  = acc_entry_w(CFG),
    localparam int unsigned PW  = ACC_DW + 1
) (
    input logic i_clk,
    input logic i_rst_n,  // assertions only
    input logic i_test_en,  // clock-gate test enable
    // group at stage U
    input logic i_u_vld,
    input logic i_u_hold,  // a W4A16 gend update: hold its old values
    input logic [R-1:0] i_u_pres,  // partial rows present after its update
    input logic [R-1:0][L-1:0][PW-1:0] i_u_old,  // its FP32 old values
    // group at stage 4 (WI)
    input logic i_wi_vld,
    input logic i_wi_upd,
    input logic i_wi_int4,
    input logic i_wi_gend,
    input logic i_wi_fp,
    input logic i_wi_bank,
    input logic [EW-1:0] i_wi_entry,
    input logic i_wi_pg_last,
    input logic [R-1:0] i_m_lw,  // rows the write stage writes now (a BF16 group ahead)
    input logic [R-1:0][L-1:0][PW-1:0] i_w_val,  // the write stage's value
    input logic [R-1:0][L-1:0][PW-1:0] i_wb,  // INT32 result register (stage 4)
    // group at stage 5 (WF)
    input logic [R-1:0] i_wf_rmask,
    input logic [R-1:0][L-1:0][PW-1:0] i_fnew,  // FP32 adder output (stage 5)
    // to the fold (ri_acc_fold)
    output logic o_f4_vld,
    output logic o_f4_fold,
    output logic o_f4_fp,
    output logic o_f4_bank,
    output logic [EW-2:0] o_f4_entry,
    output logic o_f4_pg_last,
    output logic [R-1:0] o_f4_pres,
    output logic [R-1:0][L-1:0][PW-1:0] o_p_int,  // stage 4
    output logic [R-1:0][L-1:0][PW-1:0] o_p_fp,  // stage 5
    // the partials a gend group folds at its write stage (shadow check of ri_acc_rmw)
    output logic [R-1:0] o_pres5,
    output logic [R-1:0][L-1:0][PW-1:0] o_fo5
);

  typedef logic [R-1:0][L-1:0][PW-1:0] entry_t;
  typedef logic [R-1:0] rmask_t;

  rmask_t pres4_r;  // present partial rows, stage 4
  rmask_t pres5_r;
  entry_t fo4_r;  // binary32 old values, stage 4
  entry_t fo5_r;
  entry_t fo5_nxt;
  logic   fo_en4;
  logic   fo_en5;

  assign fo_en4 = i_u_hold;
  assign fo_en5 = i_wi_upd && i_wi_fp && i_wi_gend;

  always_ff @(posedge i_clk) begin
    if (i_u_vld) begin
      pres4_r <= i_u_pres;
    end
    if (i_wi_vld) begin
      pres5_r <= pres4_r;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      fo5_nxt[r] = i_m_lw[r] ? i_w_val[r] : fo4_r[r];
    end
  end

  logic fo_gclk;
  ri_clk_gate u_cg_fo (
      .i_clk    (i_clk),
      .i_en     (fo_en4 || fo_en5),
      .i_test_en(i_test_en),
      .o_gclk   (fo_gclk)
  );

  always_ff @(posedge fo_gclk) begin
    if (fo_en4) begin
      fo4_r <= i_u_old;
    end
    if (fo_en5) begin
      fo5_r <= fo5_nxt;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      o_p_fp[r] = i_wf_rmask[r] ? i_fnew[r] : fo5_r[r];
    end
  end
  assign o_p_int      = i_wb;
  assign o_f4_vld     = i_wi_vld && i_wi_int4;
  assign o_f4_fold    = i_wi_upd && i_wi_int4 && i_wi_gend;
  assign o_f4_fp      = i_wi_fp;
  assign o_f4_bank    = i_wi_bank;
  assign o_f4_entry   = i_wi_entry[EW-2:0];
  assign o_f4_pg_last = i_wi_pg_last;
  assign o_f4_pres    = pres4_r;
  assign o_pres5      = pres5_r;
  assign o_fo5        = fo5_r;

  // ------------------------------------------------------------ parameter checks
  if (EW < 2) begin : g_bad_ew
    $error("ri_acc_rmw_i4: entry index too narrow for two halves");
  end

`ifndef SYNTHESIS
  // An INT4 entry is a logical entry below E/2 (its sums live in the upper half).
  a_i4_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_f4_vld |-> !i_wi_entry[EW-1])
  else $error("ri_acc_rmw_i4: INT4 group for a physical entry of the upper half");
`endif

endmodule
