// ri_bsch_gq: group queue of the bitmap scheduler (FIFO ID 13). Holds DEPTH closed groups
// between the packers and the issue register, first-word fall-through. Each entry has a
// control field (group information without the scale record, FP8 fields included, dep,
// slot valid bits, row tags, tile columns, column positions) and a data field (weight
// values, weight poison, the group's scales and sc_poison), each with its own even parity
// bit; i_flip_ctrl and i_flip_data invert the stored bit at the push (injection). Both
// are checked when the entry is popped (o_ctrl_err, o_data_err in the pop cycle).
// At the push the queue sets grp.int4 from the layer and ORs into dep the INT4 spacing:
// the group before it in stream order (the previous push) was a gend group of the same
// bank and entry, so the issue stage waits one cycle when both would issue back to back.
// That predecessor is forgotten at a flush. Handshakes: push valid/ready (the packers
// decide only with room), pop by i_pop. Latency: push to head one cycle.
module ri_bsch_gq
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_bsch_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned S = CFG.NUM_SLOTS,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic           i_clk,         // clock
    input  logic           i_rst_n,       // synchronous reset, active low
    input  logic           i_flush,       // drop every group
    input  logic           i_int4,        // layer has INT4 weights
    // push side: a closed group
    input  logic           i_push_valid,  // group offered
    output logic           o_push_ready,  // space available
    /* verilator lint_off UNUSEDSIGNAL */  // int4: set here from the layer
    input  grp_t           i_grp,         // group information (int4 set here)
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           i_dep,         // BF16: FP32 spacing to its predecessor
    input  logic  [ S-1:0] i_slot_valid,  // valid slots
    input  slot_t [ S-1:0] i_slot,        // slots
    input  logic           i_flip_ctrl,   // store the control parity inverted
    input  logic           i_flip_data,   // store the data parity inverted
    // pop side: the oldest group
    output logic           o_valid,       // a group is held
    input  logic           i_pop,         // it issues
    output grp_t           o_grp,
    output logic           o_dep,         // wait one cycle after an issue
    output logic  [ S-1:0] o_slot_valid,
    output slot_t [ S-1:0] o_slot,
    output logic  [CW-1:0] o_count,       // groups held
    output logic           o_ctrl_err,    // popped entry: control parity fails
    output logic           o_data_err     // popped entry: data parity fails
);

  // Group information of the control field: grp_t without the scale record.
  typedef struct packed {
    logic       buf_id;
    logic       bank;
    logic [7:0] entry;
    logic       job_last;
    logic       pg_last;
    logic       dtype;
    logic       marker;
    logic [1:0] bpos;
    logic       qlast;
    logic       int4;
    logic       gend;
    logic       fp8;
    logic       act_e5m2;
    logic       wt_e5m2;
  } gq_info_t;

  typedef struct packed {
    gq_info_t          info;
    logic              dep;
    logic [S-1:0]      slot_valid;
    logic [S-1:0][1:0] row;
    logic [S-1:0][3:0] tcol;
    logic [S-1:0][1:0] col;
  } gq_ctrl_t;

  typedef struct packed {
    logic [S-1:0][VAL_W-1:0] wt;
    logic [S-1:0]            poison;
    logic [3:0][15:0]        scale;
    logic                    sc_poison;
  } gq_data_t;

  typedef struct packed {
    logic     par_ctrl;
    logic     par_data;
    gq_ctrl_t ctrl;
    gq_data_t data;
  } gq_entry_t;

  gq_entry_t       gq_in;
  gq_entry_t       gq_out;
  logic            push;
  logic            dep4;
  logic            prev_gend_r;  // the last group pushed ends a weight group
  logic            prev_bank_r;
  logic      [7:0] prev_entry_r;
  /* verilator lint_off UNUSEDSIGNAL */  // parity is kept per field outside the FIFO
  logic            fifo_par;
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------ INT4 spacing
  assign push = i_push_valid && o_push_ready && !i_flush;
  assign dep4 = prev_gend_r && (prev_bank_r == i_grp.bank) && (prev_entry_r == i_grp.entry);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      prev_gend_r <= 1'b0;
    end else if (push) begin
      prev_gend_r <= i_grp.gend;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      prev_bank_r  <= i_grp.bank;
      prev_entry_r <= i_grp.entry;
    end
  end

  // ------------------------------------------------------------ push
  always_comb begin
    gq_in.ctrl.info.buf_id   = i_grp.buf_id;
    gq_in.ctrl.info.bank     = i_grp.bank;
    gq_in.ctrl.info.entry    = i_grp.entry;
    gq_in.ctrl.info.job_last = i_grp.job_last;
    gq_in.ctrl.info.pg_last  = i_grp.pg_last;
    gq_in.ctrl.info.dtype    = i_grp.dtype;
    gq_in.ctrl.info.marker   = i_grp.marker;
    gq_in.ctrl.info.bpos     = i_grp.bpos;
    gq_in.ctrl.info.qlast    = i_grp.qlast;
    gq_in.ctrl.info.int4     = i_int4;
    gq_in.ctrl.info.gend     = i_grp.gend;
    gq_in.ctrl.info.fp8      = i_grp.fp8;
    gq_in.ctrl.info.act_e5m2 = i_grp.act_e5m2;
    gq_in.ctrl.info.wt_e5m2  = i_grp.wt_e5m2;
    gq_in.ctrl.dep           = i_dep || dep4;
    gq_in.ctrl.slot_valid    = i_slot_valid;
    gq_in.data.scale         = i_grp.scale;
    gq_in.data.sc_poison     = i_grp.sc_poison;
    for (int s = 0; s < S; s++) begin
      gq_in.ctrl.row[s]    = i_slot[s].row;
      gq_in.ctrl.tcol[s]   = i_slot[s].tcol;
      gq_in.ctrl.col[s]    = i_slot[s].col;
      gq_in.data.wt[s]     = i_slot[s].wt;
      gq_in.data.poison[s] = i_slot[s].poison;
    end
    gq_in.par_ctrl = (^gq_in.ctrl) ^ i_flip_ctrl;
    gq_in.par_data = (^gq_in.data) ^ i_flip_data;
  end

  ri_fifo #(
      .WIDTH ($bits(gq_entry_t)),
      .DEPTH (DEPTH),
      .PARITY(1'b0)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_push_valid),
      .o_push_ready(o_push_ready),
      .i_push_data (gq_in),
      .o_pop_valid (o_valid),
      .i_pop_ready (i_pop),
      .o_pop_data  (gq_out),
      .o_count     (o_count),
      .o_parity_err(fifo_par)
  );

  // ------------------------------------------------------------ head
  always_comb begin
    o_grp           = '0;
    o_grp.buf_id    = gq_out.ctrl.info.buf_id;
    o_grp.bank      = gq_out.ctrl.info.bank;
    o_grp.entry     = gq_out.ctrl.info.entry;
    o_grp.job_last  = gq_out.ctrl.info.job_last;
    o_grp.pg_last   = gq_out.ctrl.info.pg_last;
    o_grp.dtype     = gq_out.ctrl.info.dtype;
    o_grp.marker    = gq_out.ctrl.info.marker;
    o_grp.bpos      = gq_out.ctrl.info.bpos;
    o_grp.qlast     = gq_out.ctrl.info.qlast;
    o_grp.int4      = gq_out.ctrl.info.int4;
    o_grp.gend      = gq_out.ctrl.info.gend;
    o_grp.fp8       = gq_out.ctrl.info.fp8;
    o_grp.act_e5m2  = gq_out.ctrl.info.act_e5m2;
    o_grp.wt_e5m2   = gq_out.ctrl.info.wt_e5m2;
    o_grp.scale     = gq_out.data.scale;
    o_grp.sc_poison = gq_out.data.sc_poison;
    o_dep           = gq_out.ctrl.dep;
    o_slot_valid    = gq_out.ctrl.slot_valid;
    for (int s = 0; s < S; s++) begin
      o_slot[s].row    = gq_out.ctrl.row[s];
      o_slot[s].tcol   = gq_out.ctrl.tcol[s];
      o_slot[s].col    = gq_out.ctrl.col[s];
      o_slot[s].wt     = gq_out.data.wt[s];
      o_slot[s].poison = gq_out.data.poison[s];
    end
  end

  // Parity of the popped entry: checked in the cycle it issues.
  assign o_ctrl_err = i_pop && ((^gq_out.ctrl) != gq_out.par_ctrl);
  assign o_data_err = i_pop && ((^gq_out.data) != gq_out.par_data);

  // ------------------------------------------------------------ parameter checks
  if (DEPTH < 2) begin : g_depth_check
    $error("ri_bsch_gq: the packers need room for two groups");
  end

`ifndef SYNTHESIS
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("ri_bsch_gq: pop of an empty group queue");
  a_int4_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |->
      ((i_int4 || !i_grp.gend) && (i_grp.gend || (i_grp.scale == '0 && !i_grp.sc_poison))))
  else $error("ri_bsch_gq: gend without INT4, or a scale record on a group without gend");
`endif

endmodule
