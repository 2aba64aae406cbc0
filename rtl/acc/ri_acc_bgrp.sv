// ri_acc_bgrp: group strobe and row mask of a BF16 cycle. Parallel mode (8 or more BF16
// slots): every BF16 cycle is a group; quad q holds position c on INT8 slot index
// 16q + 4c and has a product when one of its positions is valid, its row tag being that of
// its first present position. Serial mode (one BF16 slot): the qlast cycle (or a marker)
// is the group's cycle and its quad has a product when slot 0 carries one. The row mask is
// the set of rows of the quads with a product in the group's cycle.
// Used by the quad reduction of every lane (ri_acc_bred) and by the accumulator control
// (ri_acc_ctl), so both see the same groups from the same ports.
// Latency: combinational. No handshake.
module ri_acc_bgrp
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  int unsigned S  = 32,
    localparam int unsigned R  = ACC_ROWS,
    localparam int unsigned NQ = (S / 4 == 1) ? 1 : S / 16
) (
    // a BF16 cycle with its group information (only the slots that carry a BF16 product
    // position are read)
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               i_valid,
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

  assign o_grp = i_valid && (!SERIAL || i_qlast || i_marker);

  if (SERIAL) begin : g_serial
    assign o_qv[0]   = o_grp && !i_marker && i_slot_valid[0];
    assign o_qrow[0] = i_row[0];
  end else begin : g_parallel
    always_comb begin
      for (int unsigned q = 0; q < NQ; q++) begin
        o_qv[q]   = 1'b0;
        o_qrow[q] = '0;
        // row tag of the first present position (all present positions carry it)
        for (int c = NPOS - 1; c >= 0; c--) begin
          if (i_slot_valid[16*q+4*c]) begin
            o_qrow[q] = i_row[16*q+4*c];
          end
        end
        o_qv[q] = o_grp && !i_marker && (i_slot_valid[16*q+:16] & 16'h1111) != '0;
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
  if (!SERIAL && (S % 16 != 0 || NQ != 2)) begin : g_bad_slots
    $error("ri_acc_bgrp: BF16 slots must form two quads (parallel) or one slot (serial)");
  end

endmodule
