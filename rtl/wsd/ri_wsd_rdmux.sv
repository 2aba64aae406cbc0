// ri_wsd_rdmux: shares the two scratchpad value ports between the value fetcher and the
// column-index reads of the metadata fetcher. A value request on a port always goes
// first; a column read takes a port whose value request is idle (port 1 first, as the
// value fetcher puts the first fresh word of every bundle on port 0). A request offered
// to the scratchpad and not accepted stays offered, unchanged, on the same port until
// it is accepted, whoever else asks. Each port keeps the owner and the column tag of its
// accepted reads in order, so its responses are routed back to the value fetcher or,
// with their tag, to the metadata fetcher. The owner queues are not flushed: every
// accepted read returns, and each requester drops the responses it no longer wants.
// Ports: requests valid/ready, responses in order SPM_RD_LAT cycles after acceptance
// with no backpressure. Latency: none (requests and responses pass combinationally).
module ri_wsd_rdmux
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_wsd_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WA = spm_waddr_w(CFG)
) (
    input  logic                       i_clk,          // clock
    input  logic                       i_rst_n,        // synchronous reset, active low
    /* verilator lint_off UNUSEDSIGNAL */  // assertions only
    input  logic                       i_flush,        // requesters may withdraw
    /* verilator lint_on UNUSEDSIGNAL */
    // value fetcher
    input  logic      [   1:0]         i_v_valid,      // value read per port
    output logic      [   1:0]         o_v_ready,      // value read accepted
    input  logic      [   1:0][WA-1:0] i_v_addr,       // word addresses
    output logic      [   1:0]         o_v_rsp_valid,  // value word returned
    // column-index reads of the metadata fetcher, one per cycle
    input  logic                       i_c_valid,      // column read offered
    output logic                       o_c_ready,      // column read accepted
    input  logic      [WA-1:0]         i_c_addr,       // word address
    input  wsd_ctag_t                  i_c_tag,        // buffer and word
    output logic      [   1:0]         o_c_rsp_valid,  // column word returned per port
    output wsd_ctag_t [   1:0]         o_c_rsp_tag,    // its tag
    // scratchpad value ports
    output logic      [   1:0]         o_valid,        // read requests
    input  logic      [   1:0]         i_ready,        // requests accepted
    output logic      [   1:0][WA-1:0] o_addr,         // word addresses
    input  logic      [   1:0]         i_rsp_valid,    // read data returned
    // status
    output logic                       o_idle          // no read outstanding
);

  localparam int unsigned OQ = 8;  // reads outstanding per port

  typedef struct packed {
    logic      col;  // column read of the metadata fetcher
    wsd_ctag_t tag;
  } own_t;

  // ------------------------------------------------------------ state
  logic [1:0] pend_r;  // request offered to the scratchpad and not accepted
  logic [1:0] pcol_r;  // the pending request is the column read

  // ------------------------------------------------------------ combinational signals
  logic [1:0] v_free;  // port not held by a pending request and no value request
  logic [1:0] c_sel;  // port carrying the column read
  logic [1:0] use_c;
  logic [1:0] use_v;
  logic [1:0] oq_ready;
  logic [1:0] oq_valid;
  own_t [1:0] oq_in;
  own_t [1:0] oq_out;
  logic [1:0] fire;

  // Port choice. A pending request keeps its port; otherwise the value fetcher owns
  // the port it asks for, and the column read takes a port left free (port 1 first).
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      v_free[p] = !pend_r[p] && !i_v_valid[p];
    end
    c_sel = '0;
    if (pend_r[0] && pcol_r[0]) begin
      c_sel[0] = 1'b1;
    end else if (pend_r[1] && pcol_r[1]) begin
      c_sel[1] = 1'b1;
    end else if (v_free[1]) begin
      c_sel[1] = 1'b1;
    end else if (v_free[0]) begin
      c_sel[0] = 1'b1;
    end
    // A requester withdraws its request only at a flush; the port then follows it.
    for (int p = 0; p < 2; p++) begin
      use_c[p] = c_sel[p] && i_c_valid;
      use_v[p] = i_v_valid[p] && !(pend_r[p] && pcol_r[p]);
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_port
    /* verilator lint_off UNUSEDSIGNAL */  // ready/valid suffice; control queue without parity
    logic [$clog2(OQ+1)-1:0] oq_count;
    logic                    oq_par;
    /* verilator lint_on UNUSEDSIGNAL */

    assign o_valid[p]   = (use_c[p] || use_v[p]) && oq_ready[p];
    assign o_addr[p]    = use_c[p] ? i_c_addr : i_v_addr[p];
    assign fire[p]      = o_valid[p] && i_ready[p];
    assign o_v_ready[p] = use_v[p] && oq_ready[p] && i_ready[p];
    assign oq_in[p].col = use_c[p];
    assign oq_in[p].tag = i_c_tag;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pend_r[p] <= 1'b0;
        pcol_r[p] <= 1'b0;
      end else begin
        pend_r[p] <= o_valid[p] && !i_ready[p];
        pcol_r[p] <= use_c[p];
      end
    end

    ri_fifo #(
        .WIDTH($bits(own_t)),
        .DEPTH(OQ)
    ) u_oq (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(fire[p]),
        .o_push_ready(oq_ready[p]),
        .i_push_data (oq_in[p]),
        .o_pop_valid (oq_valid[p]),
        .i_pop_ready (i_rsp_valid[p]),
        .o_pop_data  (oq_out[p]),
        .o_count     (oq_count),
        .o_parity_err(oq_par)
    );

    assign o_v_rsp_valid[p] = i_rsp_valid[p] && !oq_out[p].col;
    assign o_c_rsp_valid[p] = i_rsp_valid[p] && oq_out[p].col;
    assign o_c_rsp_tag[p]   = oq_out[p].tag;
  end

  assign o_c_ready = |(c_sel & oq_ready & i_ready);
  assign o_idle    = !oq_valid[0] && !oq_valid[1];

`ifndef SYNTHESIS
  a_rsp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_rsp_valid[0] || oq_valid[0]) && (!i_rsp_valid[1] || oq_valid[1]))
  else $error("ri_wsd_rdmux: response without an outstanding read");
  a_col_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(c_sel[0] && c_sel[1]))
  else $error("ri_wsd_rdmux: column read on both ports");
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(use_c[0] && use_v[0]) && !(use_c[1] && use_v[1]))
  else $error("ri_wsd_rdmux: port given to two requesters");
  a_req_stable0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_valid[0] && !i_ready[0]) |=> (o_valid[0] && $stable(
      o_addr[0]
  )))
  else $error("ri_wsd_rdmux: port 0 request withdrawn or changed");
  a_req_stable1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_valid[1] && !i_ready[1]) |=> (o_valid[1] && $stable(
      o_addr[1]
  )))
  else $error("ri_wsd_rdmux: port 1 request withdrawn or changed");
  a_col_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (|(use_c & o_valid & ~i_ready)) |=> i_c_valid)
  else $error("ri_wsd_rdmux: pending column read withdrawn by the metadata fetcher");
`endif

endmodule
