// ri_acc_bred: BF16 and FP8 quad reduction. Per pixel lane every quad of a group gives one
// quad sum fadd(fadd(p0, p1), fadd(p2, p3)) over its column positions c = 0..3, an absent
// position passing the other operand through (ri_acc_fadd_pt), placed in the row its row
// tag selects; the quads of a group have different rows.
// Parallel mode (Vision-inference, 8 BF16 slots, 16 FP8 slots): BF16 quad q (0..1) of the
// group holds position c on INT8 slot index 16q + 4c, FP8 quad q (0..3) on index 8q + 2c;
// every BF16 or FP8 cycle is a group; four adder trees per lane, the first two shared.
// Serial mode (Sensor-hub, 1 BF16 slot, 2 FP8 slots): BF16, one product per cycle on slot
// 0 at position i_bpos; FP8, one half h per cycle, position 2h on slot 0 and 2h + 1 on slot
// 2 (i_bpos = 2h). Each product is registered in a hold register of its position; the
// cycle with i_qlast is the group's cycle. One first-level adder per lane takes each pair
// the cycle after it is complete (BF16: its second product; FP8: its half) and the last
// single pair the cycle after qlast; the second level adds both pair results three cycles
// after qlast.
// Latency: BRED_LAT = ACC_BRED_LAT (5) cycles from the group's cycle (parallel: its port
// cycle; serial: the qlast cycle), whatever the pattern: the operand registers (parallel)
// or hold registers (serial), then two additions of two stages. The group strobe and the
// quads' row tags come from ri_acc_bgrp, as in the accumulator control (ri_acc_ctl).
// No handshake and no stall. The adder levels run on clocks gated by their stage valids
// (ri_clk_gate).
module ri_acc_bred
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG      = CFG_VISION,
    localparam int unsigned S        = CFG.NUM_SLOTS,
    localparam int unsigned L        = CFG.NUM_LANES,
    localparam int unsigned R        = ACC_ROWS,
    localparam int unsigned BRED_LAT = ACC_BRED_LAT
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_test_en,      // clock-gate test enable
    input  logic                      i_flush,        // drop held products and groups
    // products of a BF16 cycle
    input  logic                      i_valid,        // a BF16 or FP8 cycle (group valid)
    input  logic                      i_fp8,          // FP8 group (slot mapping)
    input  logic                      i_marker,       // marker group: no product
    // serial mode uses slot 0 (FP8: 0 and 2) with i_bpos, parallel mode slots 16q + 4c
    // (FP8: 8q + 2c)
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  1:0]              i_bpos,         // serial mode: position of the product
    input  logic                      i_qlast,        // serial mode: last product of the quad
    input  logic [S-1:0][L-1:0][31:0] i_prod,
    input  logic [S-1:0][L-1:0]       i_prod_poison,
    input  logic [S-1:0]              i_slot_valid,
    input  logic [S-1:0][  1:0]       i_row,
    /* verilator lint_on UNUSEDSIGNAL */
    // quad sums, BRED_LAT cycles after the group's cycle
    output logic                      o_valid,
    output logic [R-1:0][L-1:0][31:0] o_sum,
    output logic [R-1:0][L-1:0]       o_poison,
    output logic                      o_busy          // a group or a held product is inside
);

  localparam int unsigned NBS = S / 4;  // BF16 slots
  localparam bit SERIAL = (NBS == 1);
  localparam int unsigned NQ = SERIAL ? 1 : S / 8;  // quads per group (FP8; BF16 the first two)
  localparam int unsigned NQB = 2;  // BF16 quads of a parallel group
  localparam int unsigned F8_HI_W = 16;  // significant high half of an FP8 product
  localparam int unsigned NPOS = 4;  // column positions of a quad
  localparam int unsigned ADD_ST = 2;  // stages per addition
  localparam int unsigned T0 = 1;  // stage of the adder tree's input (after a register)

  // ------------------------------------------------------------ group strobe and stages
  logic              grp;
  logic [BRED_LAT:1] vs_r;  // stage k holds a group
  logic [BRED_LAT:0] vs;

  assign vs = {vs_r, grp};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vs_r <= '0;
    end else begin
      for (int unsigned k = 1; k <= BRED_LAT; k++) begin
        vs_r[k] <= vs[k-1] && !i_flush;
      end
    end
  end

  // ------------------------------------------------------------ operands of each quad
  logic [NQ-1:0]              q_v;  // quad has a product (tree input)
  logic [NQ-1:0][  1:0]       q_row;
  logic [NQ-1:0]              p_v;  // the same in the group's port cycle
  logic [NQ-1:0][  1:0]       p_row;
  logic [ R-1:0]              rmask;  // rows of the group (ri_acc_ctl's use)
  logic [NQ-1:0][L-1:0]       s_v;  // quad sum present (stage BRED_LAT)
  logic [NQ-1:0][L-1:0][31:0] s_x;
  logic [NQ-1:0][L-1:0]       s_p;

  ri_acc_bgrp #(
      .S(S)
  ) u_bgrp (
      .i_valid     (i_valid),
      .i_fp8       (i_fp8),
      .i_marker    (i_marker),
      .i_qlast     (i_qlast),
      .i_slot_valid(i_slot_valid),
      .i_row       (i_row),
      .o_grp       (grp),
      .o_qv        (p_v),
      .o_qrow      (p_row),
      .o_rmask     (rmask)
  );

  if (SERIAL) begin : g_serial
    // Every product is registered first (the hold registers), so the adder tree starts
    // from registers one cycle after the qlast cycle, and a new quad may start in that
    // cycle: the tree reads the holds before the new product overwrites one of them.
    logic [NPOS-1:0]              col_r;  // positions collected of the open quad
    logic [NPOS-1:0]              tv_r;  // positions of the quad at the tree input
    logic [NPOS-1:0][L-1:0][31:0] hx_r;
    logic [NPOS-1:0][L-1:0]       hp_r;
    logic [     1:0]              hrow_r;  // row tag of the last product
    logic                         cur_lo;  // a product on slot 0 (position i_bpos)
    logic                         cur_hi;  // FP8: a product on slot 2 (position i_bpos + 1)
    logic                         cur;  // a product (BF16) or a half (FP8) this cycle
    logic [NPOS-1:0]              cur_pos;  // positions it fills
    logic [     1:0]              cur_pv;  // FP8: the positions of its pair (half)

    assign cur_lo  = i_valid && !i_marker && i_slot_valid[0];
    assign cur_hi  = i_valid && !i_marker && i_fp8 && i_slot_valid[2];
    assign cur     = cur_lo || cur_hi;
    assign cur_pos = (NPOS'(cur_lo) << i_bpos) | (NPOS'(cur_hi) << (i_bpos | 2'd1));
    assign cur_pv  = {cur_hi, cur_lo};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        col_r <= '0;
        tv_r  <= '0;
      end else if (cur && i_qlast) begin
        col_r <= '0;
        tv_r  <= col_r | cur_pos;
      end else begin
        col_r <= col_r | cur_pos;
        if (i_valid && i_marker) begin
          tv_r <= '0;
        end
      end
    end

    // FP8 positions 2h + 1 come from slot 2, every other position from slot 0.
    for (genvar k = 0; k < NPOS; k++) begin : g_hold
      localparam int unsigned SRC_HI = (k % 2 == 1) ? 2 : 0;
      always_ff @(posedge i_clk) begin
        if (cur_pos[k]) begin
          if (i_fp8 && (k % 2 == 1)) begin
            hx_r[k] <= i_prod[SRC_HI];
            hp_r[k] <= i_prod_poison[SRC_HI];
          end else begin
            hx_r[k] <= i_prod[0];
            hp_r[k] <= i_prod_poison[0];
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (cur) begin
        hrow_r <= cur_lo ? i_row[0] : i_row[2];
      end
    end

    always_comb begin
      q_v[0]   = vs[T0] && (tv_r != '0);
      q_row[0] = hrow_r;
    end

    assign o_busy = (vs_r != '0) || (col_r != '0);

    // ---------------------------------------------------------- adder tree
    // One first-level adder per lane serves both pairs of a quad; every select comes from
    // registers. A pair whose second product arrives in cycle c enters the adder in c + 1
    // from the hold registers. In the qlast cycle q the last product's pair k either
    // completes (it enters in q + 1) or holds one product (it enters in q + 1 and passes
    // through). The other pair j is held for the second level: its sum when it completed
    // before q (it left the adder by q + 2), its one product copied in q + 1 (the hold
    // registers are intact until the next quad's first product lands at the end of
    // q + 1). The second level adds pair 0 and pair 1 in q + 3, so the quad sum leaves in
    // q + 5, as with two first-level adders. The adder takes at most one pair per cycle:
    // one product arrives per cycle, and the product that closes a quad either completes
    // its pair or leaves it single, never both. The next quad's writes of the held pair
    // come in q + 3 (a copy, read-before-write) or in q + 5 or later (a sum).
    // FP8: both products of a half arrive together, so every half completes its pair in its
    // cycle and enters the adder the next (a single product passes through); the held pair
    // j is always a result of the adder (a copy of a single product in q + 1, when it
    // happens, writes the same bits as that pass-through).
    localparam int unsigned DL = 4;  // qlast delay line: pair k at 1, second level at 3
    logic          qz;  // a quad with a product closes (qlast cycle)
    logic          comp;  // the product completes its pair
    logic          comp_r;  // a pair completed last cycle: it enters the adder now
    logic          cpair_r;  // ... that pair
    logic [   1:0] cpv_r;  // ... its positions (BF16: both)
    logic [   3:1] cj_r;  // a pair completed before its quad's qlast cycle, by age
    logic          ks_r;  // the last cycle closed a quad with its last pair single
    logic [  DL:1] qz_r;
    logic [DL-1:1] yk_r;  // pair of the last product (pair k), by age
    logic [   3:2] jv_r;  // pair j holds a product, from q + 2

    assign qz   = cur && i_qlast;
    assign comp = i_fp8 ? cur : (cur && col_r[i_bpos^2'd1]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        comp_r <= 1'b0;
        cj_r   <= '0;
        ks_r   <= 1'b0;
        qz_r   <= '0;
        jv_r   <= '0;
      end else begin
        comp_r <= comp;
        cj_r   <= {cj_r[2:1], comp && !i_qlast};
        ks_r   <= qz && !comp;
        qz_r   <= {qz_r[DL-1:1], qz};
        jv_r   <= {jv_r[2], qz_r[1] && (tv_r[2*!yk_r[1]+:2] != '0)};
      end
    end

    always_ff @(posedge i_clk) begin
      cpair_r <= i_bpos[1];
      cpv_r   <= i_fp8 ? cur_pv : 2'b11;
      yk_r    <= {yk_r[DL-2:1], i_bpos[1]};
    end

    // First level: the pair that completed last cycle, else the last pair of the quad
    // that closed last cycle (one product, passed through).
    logic       iss;  // a pair enters the first level
    logic       iss_r;
    logic       op_pair;
    logic [1:0] op_pv;
    logic       j_pair;  // pair j of the quad that closed last cycle
    logic [1:0] j_pv;  // its positions
    logic       j_copy;  // pair j holds one product: copy it for the second level

    assign iss     = comp_r || ks_r;
    assign op_pair = comp_r ? cpair_r : yk_r[1];
    assign op_pv   = comp_r ? cpv_r : tv_r[2*yk_r[1]+:2];
    assign j_pair  = !yk_r[1];
    assign j_pv    = tv_r[2*j_pair+:2];
    assign j_copy  = qz_r[1] && (j_pv == 2'b01 || j_pv == 2'b10);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        iss_r <= 1'b0;
      end else begin
        iss_r <= iss;
      end
    end

    logic en1;  // first level: a pair entering or in its first stage
    logic en2;  // second level: a quad at q + 3 or q + 4
    assign en1 = iss || iss_r;
    assign en2 = qz_r[3] || qz_r[4];

    // Each adder level runs on a clock gated by its enable (ri_clk_gate); the enable also
    // stays on its registers.
    logic l1_gclk;
    ri_clk_gate u_cg_l1 (
        .i_clk    (i_clk),
        .i_en     (en1),
        .i_test_en(i_test_en),
        .o_gclk   (l1_gclk)
    );
    logic l2_gclk;
    ri_clk_gate u_cg_l2 (
        .i_clk    (i_clk),
        .i_en     (en2),
        .i_test_en(i_test_en),
        .o_gclk   (l2_gclk)
    );

    for (genvar p = 0; p < L; p++) begin : g_lane
      logic        l1_v;
      logic [31:0] l1_x;
      logic        l1_p;
      logic [31:0] hs_x_r;  // pair j for the second level: its sum or its one product
      logic        hs_p_r;

      ri_acc_fadd_pt #(
          .STAGES(ADD_ST)
      ) u_l1 (
          .i_clk(l1_gclk),
          .i_en (en1),
          .i_va (op_pv[0]),
          .i_a  (hx_r[2*op_pair][p]),
          .i_pa (hp_r[2*op_pair][p]),
          .i_vb (op_pv[1]),
          .i_b  (hx_r[2*op_pair+1][p]),
          .i_pb (hp_r[2*op_pair+1][p]),
          .o_v  (l1_v),
          .o_s  (l1_x),
          .o_p  (l1_p)
      );

      always_ff @(posedge i_clk) begin
        if (cj_r[3]) begin
          hs_x_r <= l1_x;
          hs_p_r <= l1_p;
        end else if (j_copy) begin
          hs_x_r <= hx_r[2*j_pair+j_pv[1]][p];
          hs_p_r <= hp_r[2*j_pair+j_pv[1]][p];
        end
      end

      // Second level: fadd(pair 0 sum, pair 1 sum); pair k comes from the adder output.
      logic        va;
      logic [31:0] a;
      logic        pa;
      logic        vb;
      logic [31:0] b;
      logic        pb;
      always_comb begin
        if (yk_r[3]) begin
          {va, a, pa} = {jv_r[3], hs_x_r, hs_p_r};
          {vb, b, pb} = {l1_v, l1_x, l1_p};
        end else begin
          {va, a, pa} = {l1_v, l1_x, l1_p};
          {vb, b, pb} = {jv_r[3], hs_x_r, hs_p_r};
        end
      end

      ri_acc_fadd_pt #(
          .STAGES(ADD_ST)
      ) u_l2 (
          .i_clk(l2_gclk),
          .i_en (en2),
          .i_va (va),
          .i_a  (a),
          .i_pa (pa),
          .i_vb (vb),
          .i_b  (b),
          .i_pb (pb),
          .o_v  (s_v[0][p]),
          .o_s  (s_x[0][p]),
          .o_p  (s_p[0][p])
      );
    end

`ifndef SYNTHESIS
    // The schedule's premise: at most one pair enters the first level per cycle.
    a_one_pair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(comp_r && ks_r))
    else $error("ri_acc_bred: two pairs enter the first-level adder in one cycle");
    // FP8 halves: a half starts at an even position, fills no position twice in a quad
    // and keeps the quad's row tag.
    a_fp8_half :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cur && i_fp8) |-> (!i_bpos[0] && ((col_r & cur_pos) == '0)))
    else $error("ri_acc_bred: FP8 half at an odd position or repeated in its quad");
    a_fp8_half_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cur_lo && cur_hi) |-> (i_row[0] == i_row[2]))
    else $error("ri_acc_bred: the two products of an FP8 half have different rows");
`endif

  end else begin : g_parallel
    // The products of the group's port cycle are registered first (operand registers on
    // a clock gated by the group strobe), so no port reaches the adder tree in its cycle.
    logic [NQ-1:0][NPOS-1:0]              pv;  // position present, port cycle
    logic [NQ-1:0][NPOS-1:0][L-1:0][31:0] px;
    logic [NQ-1:0][NPOS-1:0][L-1:0]       pp;
    logic [NQ-1:0][NPOS-1:0]              opv_r;
    logic [NQ-1:0][NPOS-1:0][L-1:0][31:0] opx_r;
    logic [NQ-1:0][NPOS-1:0][L-1:0]       opp_r;
    logic [NQ-1:0][     1:0]              qrow_r;
    logic [NQ-1:0][NPOS-1:0]              op_v;  // adder tree input
    logic [NQ-1:0][NPOS-1:0][L-1:0][31:0] op_x;
    logic [NQ-1:0][NPOS-1:0][L-1:0]       op_p;

    // Slot index of position c of quad q in either mode. Trees 0 and 1 take BF16 quads 0
    // and 1 or FP8 quads 0 and 1 (a 2:1 select in front of their operand registers, none
    // for position 0 of quad 0); trees 2 and 3 take FP8 quads 2 and 3 only.
    function automatic int unsigned pos_slot(input logic fp8, input int unsigned q,
                                             input int unsigned c);
      return (fp8 || q >= NQB) ? (8 * q + 2 * c) : (16 * q + 4 * c);
    endfunction

    always_comb begin
      for (int unsigned q = 0; q < NQ; q++) begin
        for (int unsigned c = 0; c < NPOS; c++) begin
          pv[q][c] = i_valid && !i_marker && (i_fp8 || q < NQB) &&
              i_slot_valid[pos_slot(i_fp8, q, c)];
          px[q][c] = i_prod[pos_slot(i_fp8, q, c)];
          pp[q][c] = i_prod_poison[pos_slot(i_fp8, q, c)];
        end
      end
    end

    logic op_gclk;
    ri_clk_gate u_cg_op (
        .i_clk    (i_clk),
        .i_en     (grp),
        .i_test_en(i_test_en),
        .o_gclk   (op_gclk)
    );

    // The operand registers of trees 2 and 3 load only for FP8 groups (their valid bits
    // for every group, so a BF16 group leaves them absent) and keep only the high half of
    // each product: an FP8 product has at most eight significant bits, so its binary32
    // encoding ends in 16 zero bits (asserted below), and the constant low half trims
    // their first-level adders.
    always_ff @(posedge op_gclk) begin
      if (grp) begin
        opv_r  <= pv;
        qrow_r <= p_row;
      end
    end

    for (genvar q = 0; q < NQ; q++) begin : g_opr
      if (q < NQB) begin : g_full
        always_ff @(posedge op_gclk) begin
          if (grp) begin
            opx_r[q] <= px[q];
            opp_r[q] <= pp[q];
          end
        end
      end else begin : g_fp8
        logic [NPOS-1:0][L-1:0][F8_HI_W-1:0] hi_r;
        always_ff @(posedge op_gclk) begin
          if (grp && i_fp8) begin
            opp_r[q] <= pp[q];
            for (int unsigned c = 0; c < NPOS; c++) begin
              for (int unsigned p = 0; p < L; p++) begin
                hi_r[c][p] <= px[q][c][p][31:32-F8_HI_W];
              end
            end
          end
        end
        always_comb begin
          for (int unsigned c = 0; c < NPOS; c++) begin
            for (int unsigned p = 0; p < L; p++) begin
              opx_r[q][c][p] = {hi_r[c][p], (32 - F8_HI_W)'(0)};
            end
          end
        end
        /* verilator lint_off UNUSEDSIGNAL */
        logic unused_lo;
        always_comb begin
          unused_lo = 1'b0;
          for (int unsigned c = 0; c < NPOS; c++) begin
            for (int unsigned p = 0; p < L; p++) begin
              unused_lo = unused_lo ^ (^px[q][c][p][31-F8_HI_W:0]);
            end
          end
        end
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end

    always_comb begin
      for (int unsigned q = 0; q < NQ; q++) begin
        op_v[q]  = opv_r[q];
        op_x[q]  = opx_r[q];
        op_p[q]  = opp_r[q];
        q_v[q]   = vs[T0] && (opv_r[q] != '0);
        q_row[q] = qrow_r[q];
      end
    end

    assign o_busy = (vs_r != '0);

    // ---------------------------------------------------------- adder tree
    logic en1;  // first-level additions: a group at stage 0 or 1
    logic en2;  // second level: a group at stage 2 or 3

    assign en1 = vs[T0] || vs[T0+1];
    assign en2 = vs[T0+2] || vs[T0+3];

    // Each adder level runs on a clock gated by its enable (ri_clk_gate); the enable also
    // stays on its registers.
    logic l1_gclk;
    ri_clk_gate u_cg_l1 (
        .i_clk    (i_clk),
        .i_en     (en1),
        .i_test_en(i_test_en),
        .o_gclk   (l1_gclk)
    );
    logic l2_gclk;
    ri_clk_gate u_cg_l2 (
        .i_clk    (i_clk),
        .i_en     (en2),
        .i_test_en(i_test_en),
        .o_gclk   (l2_gclk)
    );


    for (genvar q = 0; q < NQ; q++) begin : g_q
      for (genvar p = 0; p < L; p++) begin : g_lane
        logic [1:0]       l1_v;
        logic [1:0][31:0] l1_x;
        logic [1:0]       l1_p;

        for (genvar h = 0; h < 2; h++) begin : g_l1
          ri_acc_fadd_pt #(
              .STAGES(ADD_ST)
          ) u_l1 (
              .i_clk(l1_gclk),
              .i_en (en1),
              .i_va (op_v[q][2*h]),
              .i_a  (op_x[q][2*h][p]),
              .i_pa (op_p[q][2*h][p]),
              .i_vb (op_v[q][2*h+1]),
              .i_b  (op_x[q][2*h+1][p]),
              .i_pb (op_p[q][2*h+1][p]),
              .o_v  (l1_v[h]),
              .o_s  (l1_x[h]),
              .o_p  (l1_p[h])
          );
        end

        ri_acc_fadd_pt #(
            .STAGES(ADD_ST)
        ) u_l2 (
            .i_clk(l2_gclk),
            .i_en (en2),
            .i_va (l1_v[0]),
            .i_a  (l1_x[0]),
            .i_pa (l1_p[0]),
            .i_vb (l1_v[1]),
            .i_b  (l1_x[1]),
            .i_pb (l1_p[1]),
            .o_v  (s_v[q][p]),
            .o_s  (s_x[q][p]),
            .o_p  (s_p[q][p])
        );
      end
    end

`ifndef SYNTHESIS
    logic [NQ-1:0][NPOS-1:0][1:0] prow;  // row tag of each position, port cycle
    always_comb begin
      for (int unsigned q = 0; q < NQ; q++) begin
        for (int unsigned c = 0; c < NPOS; c++) begin
          prow[q][c] = i_row[pos_slot(i_fp8, q, c)];
        end
      end
    end
    // An FP8 product ends in 16 zero bits (the operand registers of trees 2 and 3 rely on
    // it).
    for (genvar q = 0; q < NQ; q++) begin : g_a_f8
      for (genvar c = 0; c < NPOS; c++) begin : g_c
        for (genvar p = 0; p < L; p++) begin : g_p
          a_fp8_low :
          assert property (@(posedge i_clk) disable iff (!i_rst_n)
            (i_fp8 && pv[q][c]) |-> (px[q][c][p][31-F8_HI_W:0] == '0))
          else $error("ri_acc_bred: FP8 product with a non-zero low half");
        end
      end
    end
    for (genvar q = 0; q < NQ; q++) begin : g_a_q
      for (genvar c = 0; c < NPOS; c++) begin : g_a_c
        a_quad_row :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          pv[q][c] |-> (prow[q][c] == p_row[q]))
        else $error("ri_acc_bred: quad %0d has two row tags", q);
      end
    end
    for (genvar q = 0; q < NQ; q++) begin : g_a_rows
      for (genvar q2 = q + 1; q2 < NQ; q2++) begin : g_other
        a_quad_rows_differ :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (p_v[q] && p_v[q2]) |-> (p_row[q] != p_row[q2]))
        else $error("ri_acc_bred: quads %0d and %0d of a group have the same row", q, q2);
      end
    end
`endif
  end

  logic unused_rmask;
  assign unused_rmask = ^{rmask, p_v, p_row};  // serial mode uses neither quad field

  // ------------------------------------------------------------ row tags, delayed
  logic [BRED_LAT:T0][NQ-1:0]      dq_v;
  logic [BRED_LAT:T0][NQ-1:0][1:0] dq_row;

  assign dq_v[T0]   = q_v;
  assign dq_row[T0] = q_row;

  for (genvar k = T0 + 1; k <= BRED_LAT; k++) begin : g_tag
    always_ff @(posedge i_clk) begin
      if (vs[k-1]) begin
        dq_v[k]   <= dq_v[k-1];
        dq_row[k] <= dq_row[k-1];
      end
    end
  end

  // Row placement: each row takes the quad tagged with it (at most one per group).
  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      for (int unsigned p = 0; p < L; p++) begin
        o_sum[r][p]    = s_x[0][p];
        o_poison[r][p] = s_p[0][p];
        for (int unsigned q = 1; q < NQ; q++) begin
          if (dq_v[BRED_LAT][q] && (32'(dq_row[BRED_LAT][q]) == r)) begin
            o_sum[r][p]    = s_x[q][p];
            o_poison[r][p] = s_p[q][p];
          end
        end
      end
    end
  end
  assign o_valid = vs[BRED_LAT];

  // ------------------------------------------------------------ parameter checks
  if (!SERIAL && (S % 32 != 0 || NQ != 4)) begin : g_bad_slots
    $error("ri_acc_bred: slots must form two BF16 and four FP8 quads (parallel) or one slot");
  end

`ifndef SYNTHESIS
  // A present quad sum at the output for every present quad of the group.
  for (genvar q = 0; q < NQ; q++) begin : g_a_out
    a_sum_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && dq_v[BRED_LAT][q]) |-> (s_v[q] == '1))
    else $error("ri_acc_bred: quad %0d sum absent at the output", q);
  end
`endif

endmodule
