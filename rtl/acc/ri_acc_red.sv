// ri_acc_red: segmented reduction network (INT8). For every pixel lane p and accumulator
// row r, sums the products of the valid slots whose row tag is r (a masked binary adder
// tree per row, wrapping like INT32) and ORs their poison bits the same way.
// INT8 products are 8 x 8 bit signed values sign-extended to 32 bits, so they are exact in
// PROD_W = 16 bits; level l of the tree is PROD_W + l bits wide and the result is
// sign-extended back to 32 bits. Registers after the last adder level and every second
// level before it (about two adder levels per 400 MHz stage); with an odd level count the
// first register follows level 1, so the ports reach the mask and one adder level only.
// Latency: RED_LAT = ceil(log2(NUM_SLOTS) / 2) cycles from i_valid to o_valid.
// No handshake and no stall; o_valid is i_valid delayed. Each registered level runs on a
// clock gated by the valid of the level below (ri_clk_gate).
module ri_acc_red
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG     = CFG_VISION,
    localparam int unsigned S       = CFG.NUM_SLOTS,
    localparam int unsigned L       = CFG.NUM_LANES,
    localparam int unsigned R       = ACC_ROWS,
    localparam int unsigned NLV     = clog2(S),
    localparam int unsigned RED_LAT = (NLV + 1) / 2
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_test_en,      // clock-gate test enable
    input  logic                      i_flush,        // drop the stage contents
    // products and row tags of one slot group
    input  logic                      i_valid,
    input  logic [S-1:0][L-1:0][31:0] i_prod,
    input  logic [S-1:0][L-1:0]       i_prod_poison,
    input  logic [S-1:0]              i_slot_valid,
    input  logic [S-1:0][  1:0]       i_row,
    // row sums, RED_LAT cycles later
    output logic                      o_valid,
    output logic [R-1:0][L-1:0][31:0] o_sum,
    output logic [R-1:0][L-1:0]       o_poison,
    output logic                      o_busy          // a group is inside the network
);

  localparam int unsigned PROD_W = 16;  // exact width of an INT8 x INT8 product
  localparam int unsigned NLEAF = 1 << NLV;  // leaves, slots padded with zeros
  localparam int unsigned SUM_W = PROD_W + NLV;  // width of a full row sum

  // Level lv holds NLEAF >> lv partial sums of PROD_W + lv bits per (row, lane).
  for (genvar lv = 0; lv <= NLV; lv++) begin : g_lv
    localparam int unsigned W = PROD_W + lv;
    localparam int unsigned N = NLEAF >> lv;
    localparam bit REG = (lv != 0) && ((lv % 2 == NLV % 2) || (lv == NLV));

    logic [R-1:0][L-1:0][N-1:0][W-1:0] sum;
    logic [R-1:0][L-1:0][N-1:0]        pois;
    logic                              vld;

    if (lv == 0) begin : g_leaf
      // Mask each product into the row its tag selects; empty slots give zero.
      always_comb begin
        for (int unsigned r = 0; r < R; r++) begin
          for (int unsigned p = 0; p < L; p++) begin
            for (int unsigned s = 0; s < NLEAF; s++) begin
              sum[r][p][s]  = PROD_W'(0);
              pois[r][p][s] = 1'b0;
              if (s < S) begin
                if (i_slot_valid[s] && (32'(i_row[s]) == r)) begin
                  sum[r][p][s]  = i_prod[s][p][PROD_W-1:0];
                  pois[r][p][s] = i_prod_poison[s][p];
                end
              end
            end
          end
        end
      end
      assign vld = i_valid;
    end else begin : g_node
      logic [R-1:0][L-1:0][  N-1:0][W-1:0] sum_c;
      logic [R-1:0][L-1:0][  N-1:0]        pois_c;
      // the previous level, by name
      logic [R-1:0][L-1:0][2*N-1:0][W-2:0] prv_sum;
      logic [R-1:0][L-1:0][2*N-1:0]        prv_pois;
      logic                                prv_vld;

      assign prv_sum  = g_lv[lv-1].sum;
      assign prv_pois = g_lv[lv-1].pois;
      assign prv_vld  = g_lv[lv-1].vld;

      // One adder level: pairs of the previous level, sign-extended by one bit.
      always_comb begin
        for (int unsigned r = 0; r < R; r++) begin
          for (int unsigned p = 0; p < L; p++) begin
            for (int unsigned i = 0; i < N; i++) begin
              sum_c[r][p][i]  = W'($signed(prv_sum[r][p][2*i])) + W'($signed(prv_sum[r][p][2*i+1]));
              pois_c[r][p][i] = prv_pois[r][p][2*i] | prv_pois[r][p][2*i+1];
            end
          end
        end
      end

      if (REG) begin : g_reg
        logic vld_r;
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            vld_r <= 1'b0;
          end else begin
            vld_r <= prv_vld && !i_flush;
          end
        end
        // Datapath register, loaded only for a valid group, on a gated clock.
        logic lv_gclk;
        ri_clk_gate u_cg (
            .i_clk    (i_clk),
            .i_en     (prv_vld),
            .i_test_en(i_test_en),
            .o_gclk   (lv_gclk)
        );
        always_ff @(posedge lv_gclk) begin
          if (prv_vld) begin
            sum  <= sum_c;
            pois <= pois_c;
          end
        end
        assign vld = vld_r;
      end else begin : g_comb
        assign sum  = sum_c;
        assign pois = pois_c;
        assign vld  = prv_vld;
      end
    end
  end

  // Root: one sum per (row, lane), sign-extended to the accumulator width.
  logic [R-1:0][L-1:0][0:0][SUM_W-1:0] root_sum;
  logic [R-1:0][L-1:0][0:0]            root_pois;

  assign root_sum  = g_lv[NLV].sum;
  assign root_pois = g_lv[NLV].pois;

  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        o_sum[r][p]    = 32'($signed(root_sum[r][p][0]));
        o_poison[r][p] = root_pois[r][p][0];
      end
    end
  end
  assign o_valid = g_lv[NLV].vld;

  // Busy while any registered level holds a group. An unregistered level repeats the
  // valid of the level below it, so it is left out: level 1 would repeat i_valid and put a
  // combinational path from the group inputs to o_busy (the group in its port cycle is
  // still counted by the scheduler's delay line, which is busy until it has left).
  logic [NLV:1] vld_vec;
  for (genvar lv = 1; lv <= NLV; lv++) begin : g_vv
    if ((lv % 2 == NLV % 2) || (lv == NLV)) begin : g_reg  // the registered levels
      assign vld_vec[lv] = g_lv[lv].vld;
    end else begin : g_comb
      assign vld_vec[lv] = 1'b0;
    end
  end
  assign o_busy = |vld_vec[NLV:1];

  // ------------------------------------------------------------ parameter checks
  if (S < 2 || (S & (S - 1)) != 0) begin : g_bad_slots
    $error("ri_acc_red: NUM_SLOTS must be a power of two >= 2");
  end
  if (SUM_W > 32) begin : g_bad_width
    $error("ri_acc_red: row sum wider than the accumulator");
  end
  if (RED_LAT > 3) begin : g_bad_lat
    $error("ri_acc_red: reduction deeper than the read-modify-write read lead");
  end

`ifndef SYNTHESIS
  // INT8 products are sign-extended 16-bit values; the narrow tree relies on it.
  for (genvar s = 0; s < S; s++) begin : g_a_sext
    for (genvar p = 0; p < L; p++) begin : g_a_lane
      a_prod_sext :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_valid && i_slot_valid[s]) |->
          (i_prod[s][p][31:PROD_W-1] == '0 || i_prod[s][p][31:PROD_W-1] == '1))
      else
        $error("ri_acc_red: product slot %0d lane %0d is not a sign-extended INT8 product", s, p);
    end
  end
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("ri_acc_red: i_valid unknown");
`endif

endmodule
