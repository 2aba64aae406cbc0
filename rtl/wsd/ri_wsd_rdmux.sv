// ri_wsd_rdmux: shares the two scratchpad value ports between the value fetcher and the
// column-index reads of the metadata fetcher. A value request on a port always goes
// first; a column read takes a port without a value request (port 1 first, as the value
// fetcher puts the first fresh word of every bundle on port 0). Each port's request goes
// through a request register with a skid (ri_req_reg), so the scratchpad sees valid
// and address from registers and its ready only enables those registers; a requester's
// ready here comes from registered state (skid empty, owner queue not full). Each port
// keeps the owner and the column tag of every request it takes in an owner queue, in
// order, with an even-parity bit (FIFO ID 9, control field): a response is routed back
// to the value fetcher or, with its tag, to the metadata fetcher. Neither the request
// registers nor the owner queues are flushed (every request taken is issued and
// returns): at i_flush each port counts the reads it holds and discards their responses,
// so the requesters restart their own counts at the flush. An owner entry that fails its
// parity check is not used: its response goes to neither requester and o_perr reports it.
// Ports: requests valid/ready, responses in order SPM_RD_LAT cycles after acceptance
// with no backpressure. Latency: request one cycle (register), response none.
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
    input  logic                       i_flush,        // discard responses of earlier reads
    // value fetcher
    input  logic      [   1:0]         i_v_valid,      // value read per port
    output logic      [   1:0]         o_v_ready,      // value read taken
    input  logic      [   1:0][WA-1:0] i_v_addr,       // word addresses
    output logic      [   1:0]         o_v_rsp_valid,  // value word returned
    // column-index reads of the metadata fetcher, one per cycle
    input  logic                       i_c_valid,      // column read offered
    output logic                       o_c_ready,      // a column read would be taken
    input  logic      [WA-1:0]         i_c_addr,       // word address
    input  wsd_ctag_t                  i_c_tag,        // buffer and word
    output logic      [   1:0]         o_c_rsp_valid,  // column word returned per port
    output wsd_ctag_t [   1:0]         o_c_rsp_tag,    // its tag
    // scratchpad value ports
    output logic      [   1:0]         o_valid,        // read requests (registered)
    input  logic      [   1:0]         i_ready,        // requests accepted
    output logic      [   1:0][WA-1:0] o_addr,         // word addresses (registered)
    input  logic      [   1:0]         i_rsp_valid,    // read data returned
    // owner-queue parity (FIFO ID 9)
    input  logic                       i_inj,          // flip the parity of the next push
    output logic                       o_wr,           // an owner entry is pushed
    output logic                       o_perr,         // a used owner entry failed
    // status
    output logic                       o_idle          // no read held or outstanding
);

  localparam int unsigned OQ = 8;  // reads taken and not returned, per port
  localparam int unsigned OQW = $clog2(OQ + 1);

  typedef struct packed {
    logic      col;  // column read of the metadata fetcher
    wsd_ctag_t tag;
  } own_t;

  // ------------------------------------------------------------ signals
  logic [1:0] rq_ready;  // request register takes a request (skid empty)
  logic [1:0] in_ready;  // port takes a request: skid empty and owner queue not full
  logic [1:0] c_sel;  // port taking the column read
  logic [1:0] use_c;
  logic [1:0] use_v;
  logic [1:0] take;  // request taken into the port's request register
  logic [1:0] oq_ready;
  logic [1:0] oq_valid;
  logic [1:0][$bits(own_t):0] oq_in;  // {parity, entry}
  logic [1:0][$bits(own_t):0] oq_out;
  own_t [1:0] own;
  logic [1:0] busy;
  logic [1:0] flip;
  logic [1:0] used;  // response of a read taken since the last flush
  logic [1:0] bad;

  // Port choice from the requests and registered state only.
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      use_v[p] = i_v_valid[p];
    end
    c_sel = '0;
    if (!i_v_valid[1] && in_ready[1]) begin
      c_sel[1] = 1'b1;
    end else if (!i_v_valid[0] && in_ready[0]) begin
      c_sel[0] = 1'b1;
    end
    use_c = c_sel & {2{i_c_valid}};
  end

  // An injection flips the parity of the first entry pushed (port 0 before port 1).
  assign flip[0] = i_inj && take[0];
  assign flip[1] = i_inj && take[1] && !take[0];
  assign o_wr    = |take;

  for (genvar p = 0; p < 2; p++) begin : g_port
    logic [OQW-1:0] oq_count;
    logic [OQW-1:0] drop_r;  // responses of reads taken before the last flush
    /* verilator lint_off UNUSEDSIGNAL */  // parity is checked here, not by the FIFO
    logic           oq_par;
    /* verilator lint_on UNUSEDSIGNAL */
    own_t           own_in;

    assign in_ready[p]  = rq_ready[p] && oq_ready[p];
    assign take[p]      = (use_c[p] || use_v[p]) && in_ready[p];
    assign o_v_ready[p] = use_v[p] && in_ready[p];
    assign own_in.col   = use_c[p];
    assign own_in.tag   = i_c_tag;
    assign oq_in[p]     = {(^own_in) ^ flip[p], own_in};

    ri_req_reg #(
        .WIDTH(WA)
    ) u_rreq (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_drop (1'b0),
        .i_valid(use_c[p] || use_v[p]),
        .o_ready(rq_ready[p]),
        .i_data (use_c[p] ? i_c_addr : i_v_addr[p]),
        .o_valid(o_valid[p]),
        .i_ready(i_ready[p]),
        .o_data (o_addr[p]),
        .o_busy (busy[p])
    );

    ri_fifo #(
        .WIDTH($bits(own_t) + 1),
        .DEPTH(OQ)
    ) u_oq (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(take[p]),
        .o_push_ready(oq_ready[p]),
        .i_push_data (oq_in[p]),
        .o_pop_valid (oq_valid[p]),
        .i_pop_ready (i_rsp_valid[p]),
        .o_pop_data  (oq_out[p]),
        .o_count     (oq_count),
        .o_parity_err(oq_par)
    );

    // At a flush every read the port holds (taken, not yet returned) is discarded,
    // including a request taken in the flush cycle.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        drop_r <= '0;
      end else if (i_flush) begin
        drop_r <= oq_count + OQW'(take[p]) - OQW'(i_rsp_valid[p]);
      end else if (i_rsp_valid[p] && drop_r != '0) begin
        drop_r <= drop_r - 1'b1;
      end
    end

    assign own[p]           = oq_out[p][$bits(own_t)-1:0];
    assign used[p]          = i_rsp_valid[p] && (drop_r == '0);
    assign bad[p]           = used[p] && (^oq_out[p]);
    assign o_v_rsp_valid[p] = used[p] && !bad[p] && !own[p].col;
    assign o_c_rsp_valid[p] = used[p] && !bad[p] && own[p].col;
    assign o_c_rsp_tag[p]   = own[p].tag;
  end

  assign o_c_ready = |c_sel;  // a port can take the column read
  assign o_perr    = |bad;
  assign o_idle    = !oq_valid[0] && !oq_valid[1] && !busy[0] && !busy[1];

`ifndef SYNTHESIS
  a_rsp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_rsp_valid[0] || oq_valid[0]) && (!i_rsp_valid[1] || oq_valid[1]))
  else $error("ri_wsd_rdmux: response without an outstanding read");
  a_col_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(c_sel))
  else $error("ri_wsd_rdmux: column read on both ports");
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (use_c & use_v) == '0)
  else $error("ri_wsd_rdmux: port given to two requesters");
`endif

endmodule
