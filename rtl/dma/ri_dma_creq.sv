// ri_dma_creq: request FIFOs of the command processor's AXI clients. The descriptor
// fetch's AR requests ({addr, len}), the completion writer's AW requests ({addr, len})
// and its W beats ({data, strb, last}) each enter a 2-entry FIFO (ri_fifo) whose push
// ready is a register, so no combinational path runs from the AXI manager back to the
// clients. Full throughput, one cycle from push to the manager.
// Parity (FIFO ID 31, control state): each entry carries one even-parity bit, inverted by
// i_flip on the first FIFO pushing in the cycle (fetch AR, then record AW, then record
// W). The head is checked while it waits: a failing head is never offered or popped, so
// no request of an untrusted address, length or last flag reaches the bus; o_par_err
// pulses once per FIFO (the entry stays until reset).
// Handshakes: valid/ready on both sides. Latency: push to o_*_valid one cycle.
module ri_dma_creq
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter  cfg_t        CFG = CFG_VISION,
    localparam int unsigned WB  = CFG.WORD_BITS,
    localparam int unsigned NBY = WB / 8
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // descriptor fetch AR requests: client side, manager side
    input  logic                i_fetch_ar_valid,
    output logic                o_fetch_ar_ready,
    input  logic [  AXI_AW-1:0] i_fetch_ar_addr,
    input  logic [AXI_LENW-1:0] i_fetch_ar_len,
    output logic                o_fetch_ar_valid,
    input  logic                i_fetch_ar_ready,
    output logic [  AXI_AW-1:0] o_fetch_ar_addr,
    output logic [AXI_LENW-1:0] o_fetch_ar_len,
    // completion record AW requests
    input  logic                i_cpl_aw_valid,
    output logic                o_cpl_aw_ready,
    input  logic [  AXI_AW-1:0] i_cpl_aw_addr,
    input  logic [AXI_LENW-1:0] i_cpl_aw_len,
    output logic                o_cpl_aw_valid,
    input  logic                i_cpl_aw_ready,
    output logic [  AXI_AW-1:0] o_cpl_aw_addr,
    output logic [AXI_LENW-1:0] o_cpl_aw_len,
    // completion record W beats
    input  logic                i_cpl_w_valid,
    output logic                o_cpl_w_ready,
    input  logic [      WB-1:0] i_cpl_w_data,
    input  logic [     NBY-1:0] i_cpl_w_strb,
    input  logic                i_cpl_w_last,
    output logic                o_cpl_w_valid,
    input  logic                i_cpl_w_ready,
    output logic [      WB-1:0] o_cpl_w_data,
    output logic [     NBY-1:0] o_cpl_w_strb,
    output logic                o_cpl_w_last,
    // parity: injection flip of the next push, push strobe, error (pulse)
    input  logic                i_flip,
    output logic                o_push,
    output logic                o_par_err
);

  localparam int unsigned NQ = 3;  // FIFOs: fetch AR, record AW, record W
  localparam int unsigned QF = 0;
  localparam int unsigned QA = 1;
  localparam int unsigned QW = 2;
  localparam int unsigned CRW = AXI_AW + AXI_LENW;  // {addr, len}
  localparam int unsigned CWW = WB + NBY + 1;  // {data, strb, last}

  logic [NQ-1:0] push;  // a FIFO takes an entry
  logic [NQ-1:0] flip;  // that entry is stored with its parity inverted
  logic [NQ-1:0] head_valid;
  logic [NQ-1:0] head_bad;  // the head fails its parity check
  logic [NQ-1:0] rep_r;  // the failing head was reported
  logic [NQ-1:0] pop;
  logic [NQ-1:0] head_par;
  logic [   1:0] fq_count;
  logic [   1:0] aq_count;
  logic [   1:0] wq_count;
  logic [NQ-1:0] fifo_perr;

  assign push = {
    i_cpl_w_valid && o_cpl_w_ready,
    i_cpl_aw_valid && o_cpl_aw_ready,
    i_fetch_ar_valid && o_fetch_ar_ready
  };

  // The injection goes to the first FIFO pushing in the cycle.
  always_comb begin
    flip = '0;
    for (int q = NQ - 1; q >= 0; q--) begin
      if (push[q]) begin
        flip    = '0;
        flip[q] = i_flip;
      end
    end
  end

  // ---------------------------------------------------------------- FIFOs
  ri_fifo #(
      .WIDTH (CRW + 1),
      .DEPTH (2),
      .PARITY(1'b0)
  ) u_fetch_arq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push_valid(i_fetch_ar_valid),
      .o_push_ready(o_fetch_ar_ready),
      .i_push_data({
        (^{i_fetch_ar_addr, i_fetch_ar_len}) ^ flip[QF], i_fetch_ar_addr, i_fetch_ar_len
      }),
      .o_pop_valid(head_valid[QF]),
      .i_pop_ready(pop[QF]),
      .o_pop_data({head_par[QF], o_fetch_ar_addr, o_fetch_ar_len}),
      .o_count(fq_count),
      .o_parity_err(fifo_perr[QF])
  );

  ri_fifo #(
      .WIDTH (CRW + 1),
      .DEPTH (2),
      .PARITY(1'b0)
  ) u_cpl_awq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_cpl_aw_valid),
      .o_push_ready(o_cpl_aw_ready),
      .i_push_data ({(^{i_cpl_aw_addr, i_cpl_aw_len}) ^ flip[QA], i_cpl_aw_addr, i_cpl_aw_len}),
      .o_pop_valid (head_valid[QA]),
      .i_pop_ready (pop[QA]),
      .o_pop_data  ({head_par[QA], o_cpl_aw_addr, o_cpl_aw_len}),
      .o_count     (aq_count),
      .o_parity_err(fifo_perr[QA])
  );

  ri_fifo #(
      .WIDTH (CWW + 1),
      .DEPTH (2),
      .PARITY(1'b0)
  ) u_cpl_wq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push_valid(i_cpl_w_valid),
      .o_push_ready(o_cpl_w_ready),
      .i_push_data({
        (^{i_cpl_w_data, i_cpl_w_strb, i_cpl_w_last}) ^ flip[QW],
        i_cpl_w_data,
        i_cpl_w_strb,
        i_cpl_w_last
      }),
      .o_pop_valid(head_valid[QW]),
      .i_pop_ready(pop[QW]),
      .o_pop_data({head_par[QW], o_cpl_w_data, o_cpl_w_strb, o_cpl_w_last}),
      .o_count(wq_count),
      .o_parity_err(fifo_perr[QW])
  );

  // ---------------------------------------------------------------- head check
  assign head_bad[QF] = head_valid[QF] && (head_par[QF] ^ (^{o_fetch_ar_addr, o_fetch_ar_len}));
  assign head_bad[QA] = head_valid[QA] && (head_par[QA] ^ (^{o_cpl_aw_addr, o_cpl_aw_len}));
  assign head_bad[QW] = head_valid[QW] &&
      (head_par[QW] ^ (^{o_cpl_w_data, o_cpl_w_strb, o_cpl_w_last}));

  assign o_fetch_ar_valid = head_valid[QF] && !head_bad[QF];
  assign o_cpl_aw_valid = head_valid[QA] && !head_bad[QA];
  assign o_cpl_w_valid = head_valid[QW] && !head_bad[QW];
  assign pop = {
    i_cpl_w_ready && o_cpl_w_valid,
    i_cpl_aw_ready && o_cpl_aw_valid,
    i_fetch_ar_ready && o_fetch_ar_valid
  };

  // A failing head is never popped (no flush): reported once, kept until reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_r <= '0;
    end else begin
      rep_r <= rep_r | head_bad;
    end
  end

  assign o_push    = |push;
  assign o_par_err = (head_bad & ~rep_r) != '0;

  logic unused_ok;
  assign unused_ok = &{1'b0, fq_count, aq_count, wq_count, fifo_perr};

`ifndef SYNTHESIS
  a_bad_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop & head_bad) == '0);
  a_bad_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_bad != '0 |=> (head_bad & $past(
      head_bad
  )) == $past(
      head_bad
  ));
  a_flip_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(flip));
`endif

endmodule
