// ri_acc_bgrp: group strobe and row mask of a BF16 or FP8 cycle. Parallel mode (8 or more
// BF16 slots): every such cycle is a group. BF16: quad q (0..1) holds position c on INT8
// slot index 16q + 4c; FP8 (i_fp8): quad q (0..NQ-1) holds position c on index 8q + 2c. A
// quad has a product when one of its positions is valid, its row tag being that of its
// first present position. Serial mode (one BF16 slot, two FP8 slots): the qlast cycle (or
// a marker) is the group's cycle; its quad has a product when slot 0 carries one (BF16) or
// slot 0 or 2 does (FP8: one half of the quad, positions 2h and 2h + 1), with the row tag
// of the first present one. The row mask is the set of rows of the quads with a product
// in the group's cycle.
// Used by the quad reduction of every lane (ri_acc_bred) and by the accumulator control
// (ri_acc_ctl), so both see the same groups from the same ports.
// Latency: combinational. No handshake.
module ri_acc_bgrp
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  int unsigned S  = 32,
    localparam int unsigned R  = ACC_ROWS,
    localparam int unsigned NQ = (S / 4 == 1) ? 1 : S / 8
) (
    // a BF16 or FP8 cycle with its group information (only the slots that carry a product
    // position are read)
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               i_valid,
    input  logic               i_fp8,         // FP8 group: quads on slot indices 8q + 2c
    input  logic               i_marker,
    input  logic               i_qlast,
    input  logic [ S-1:0]      i_slot_valid,
    input  logic [ S-1:0][1:0] i_row,
    /* verilator lint_on UNUSEDSIGNAL */
    // the cycle as a group of the accumulator
    output logic               o_grp,         // this cycle is a group (or a marker)
    output logic [NQ-1:0]      o_qv,          // quad has a product (only with o_grp)
    output logic [NQ-1:0][1:0] o_qrow,        // its row tag
    output logic [ R-1:0]      o_rmask        // rows the group's quad sums update
);

  localparam bit SERIAL = (S / 4 == 1);
  localparam int unsigned NPOS = 4;  // column positions of a quad
  localparam int unsigned NQB = 2;  // BF16 quads of a parallel group

  assign o_grp = i_valid && (!SERIAL || i_qlast || i_marker);

  if (SERIAL) begin : g_serial
    logic f8_lo;  // FP8: position 2h present (slot 0)
    logic f8_hi;  // FP8: position 2h + 1 present (slot 2)
    assign f8_lo     = i_slot_valid[0];
    assign f8_hi     = i_fp8 && i_slot_valid[2];
    assign o_qv[0]   = o_grp && !i_marker && (f8_lo || f8_hi);
    assign o_qrow[0] = (f8_lo || !i_fp8) ? i_row[0] : i_row[2];
  end else begin : g_parallel
    // Slot index of position c of quad q in either mode.
    function automatic int unsigned pos_slot(input logic fp8, input int unsigned q,
                                             input int unsigned c);
      return (fp8 || q >= NQB) ? (8 * q + 2 * c) : (16 * q + 4 * c);
    endfunction

    always_comb begin
      for (int unsigned q = 0; q < NQ; q++) begin
        o_qv[q]   = 1'b0;
        o_qrow[q] = '0;
        if (i_fp8 || q < NQB) begin
          // row tag of the first present position (all present positions carry it)
          for (int c = NPOS - 1; c >= 0; c--) begin
            if (i_slot_valid[pos_slot(i_fp8, q, c)]) begin
              o_qrow[q] = i_row[pos_slot(i_fp8, q, c)];
            end
          end
          for (int unsigned c = 0; c < NPOS; c++) begin
            if (i_slot_valid[pos_slot(i_fp8, q, c)]) begin
              o_qv[q] = o_grp && !i_marker;
            end
          end
        end
      end
    end
  end

  always_comb begin
    o_rmask = '0;
    for (int unsigned q = 0; q < NQ; q++) begin
      if (o_qv[q]) begin
        o_rmask[o_qrow[q]] = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------ parameter checks
  if (!SERIAL && (S % 32 != 0 || NQ != 4)) begin : g_bad_slots
    $error("ri_acc_bgrp: slots must form two BF16 and four FP8 quads (parallel) or one slot");
  end

endmodule
