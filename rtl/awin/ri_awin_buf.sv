// ri_awin_buf: the two window buffers and the per-slot select stage.
// Each buffer holds WIN_CH K positions x NUM_LANES pixels of INT8 bytes plus one poison
// bit per byte, in flip-flops. Write port: one pixel column per cycle with byte enables
// over the K positions (from ri_awin_wpipe); a buffer is written only while it is not
// full, so writes never meet selects of the same buffer. Select stage (AWIN_SEL_LAT = 1):
// for every slot s, o_act[s][p] = buffer[i_sel_buf][i_sel_kcol[s]][p] for all lanes p,
// registered; the 2 x WIN_CH : 1 mux of NUM_LANES bytes per slot is the only logic of
// the stage. Each buffer's storage is clocked through ri_clk_gate, enabled only while the
// write bus addresses it. The output registers load only for groups with valid slots (i_sel_load);
// o_act_valid is the registered i_sel_valid. BF16 (i_sel_bf16): slot j's element is the
// byte pair at 2 x i_sel_kcol[4j]; low byte on o_act[4j], high byte on o_act[4j+1], the
// poison of the pair on o_act_poison[4j], indices 4j+2 and 4j+3 zero. FP8 (i_sel_fp8): the
// INT8 select on the even indices 2j (FP8 slot j), the odd indices zero.
module ri_awin_buf
  import ri_cfg_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned L = CFG.NUM_LANES,
    localparam int unsigned WC = CFG.WIN_CH,
    localparam int unsigned KW = kcol_w(CFG),
    localparam int unsigned PW = (L > 1) ? $clog2(L) : 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_test_en,    // clock-gate test enable
    // write port
    input  logic                       i_wr_valid,
    input  logic                       i_wr_buf,
    input  logic [PW-1:0]              i_wr_pix,
    input  logic [WC-1:0]              i_wr_we,
    input  logic [WC-1:0][   7:0]      i_wr_data,
    input  logic [WC-1:0]              i_wr_poison,
    // select stage
    input  logic                       i_sel_valid,
    input  logic                       i_sel_load,   // group has valid slots
    input  logic                       i_sel_buf,
    input  logic                       i_sel_bf16,   // BF16 group: slot j on index 4j
    input  logic                       i_sel_fp8,    // FP8 group: slot j on index 2j
    input  logic [ S-1:0][KW-1:0]      i_sel_kcol,
    output logic                       o_act_valid,
    output logic [ S-1:0][ L-1:0][7:0] o_act,
    output logic [ S-1:0][ L-1:0]      o_act_poison
);

  if ((1 << KW) != WC) begin : g_bad_kw
    $error("ri_awin_buf: WIN_CH must be a power of two equal to 2^kcol_w");
  end

  // ---------------------------------------------------------------- storage
  logic [1:0][WC-1:0][L-1:0][7:0] data_r;  // both banks, as read by the select stage
  logic [1:0][WC-1:0][L-1:0]      poison_r;

  // Each buffer's register bank runs on its own gated clock, enabled only in the cycles
  // the write bus addresses that buffer (one pixel column per cycle, during a fill), so
  // the bank holds its contents without a clock edge while it is read or idle. The
  // gate's enable comes from the write bus register (i_clk domain), so it is stable
  // before the latch closes; the column and byte enables stay as operand gating.
  for (genvar b = 0; b < 2; b++) begin : g_buf
    logic                      gclk;
    logic [WC-1:0][L-1:0][7:0] bank_data_r;
    logic [WC-1:0][L-1:0]      bank_poison_r;

    assign data_r[b]   = bank_data_r;
    assign poison_r[b] = bank_poison_r;

    ri_clk_gate u_cg (
        .i_clk    (i_clk),
        .i_en     (i_wr_valid && (i_wr_buf == b[0])),
        .i_test_en(i_test_en),
        .o_gclk   (gclk)
    );

    for (genvar p = 0; p < L; p++) begin : g_pix
      logic col_we;

      always_comb begin
        col_we = i_wr_valid && (i_wr_buf == b[0]) && (i_wr_pix == PW'(p));
      end

      for (genvar j = 0; j < WC; j++) begin : g_pos
        always_ff @(posedge gclk) begin
          if (col_we && i_wr_we[j]) begin
            bank_data_r[j][p]   <= i_wr_data[j];
            bank_poison_r[j][p] <= i_wr_poison[j];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- select stage
  logic                     act_valid_r;
  logic [S-1:0][L-1:0][7:0] act_r;
  logic [S-1:0][L-1:0]      act_poison_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_valid_r <= 1'b0;
    end else begin
      act_valid_r <= i_sel_valid;
    end
  end

  // BF16: slot j's window column (in elements) arrives on index 4j; its element is the
  // byte pair (2 kcol, 2 kcol + 1). Index 4j selects the low byte, index 4j + 1 the high
  // byte (from the column of index 4j), indices 4j + 2 and 4j + 3 are zero. The column
  // choice is a 2:1 mux in front of the select; the poison of both bytes goes to 4j.
  logic [S-1:0][KW-1:0]      sel_col;
  logic [S-1:0][ L-1:0][7:0] sel_data;
  logic [S-1:0][ L-1:0]      sel_pois;

  for (genvar s = 0; s < S; s++) begin : g_slot
    localparam int unsigned Q = s % TILE_DIM;  // cell of the BF16 slot
    localparam int unsigned S0 = s - Q;  // index carrying the BF16 slot

    always_comb begin
      sel_col[s] = i_sel_kcol[s];
      if (i_sel_bf16 && Q < 2) begin
        sel_col[s] = {i_sel_kcol[S0][KW-2:0], Q[0]};
      end
      sel_data[s] = data_r[i_sel_buf][sel_col[s]];
      sel_pois[s] = poison_r[i_sel_buf][sel_col[s]];
    end

    always_ff @(posedge i_clk) begin
      if (i_sel_valid && i_sel_load) begin
        if (i_sel_fp8 && s % 2 == 1) begin
          act_r[s]        <= '0;
          act_poison_r[s] <= '0;
        end else if (!i_sel_bf16) begin
          act_r[s]        <= sel_data[s];
          act_poison_r[s] <= sel_pois[s];
        end else if (Q == 0) begin
          act_r[s]        <= sel_data[s];
          act_poison_r[s] <= sel_pois[s] | sel_pois[(Q==0)?s+1 : s];
        end else if (Q == 1) begin
          act_r[s]        <= sel_data[s];
          act_poison_r[s] <= '0;
        end else begin
          act_r[s]        <= '0;
          act_poison_r[s] <= '0;
        end
      end
    end
  end

  always_comb begin
    o_act_valid  = act_valid_r;
    o_act        = act_r;
    o_act_poison = act_poison_r;
  end

  // ---------------------------------------------------------------- assertions
`ifndef SYNTHESIS
  a_act_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sel_valid |=> o_act_valid);
  a_load_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sel_load |-> i_sel_valid);
`endif

endmodule
