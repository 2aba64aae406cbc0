// ri_hs_cdc: request/acknowledge handshake synchronizer carrying one WIDTH-bit word
// from the source to the destination clock domain (two-phase: a request toggle and an
// acknowledge toggle, each through ri_sync). The source word is held in a source
// register from acceptance until the acknowledge returns; o_dst_data is that register,
// stable whenever o_dst_valid is high, so the bus needs no synchronizer of its own.
// Handshakes: valid/ready on both sides; one word in flight at a time.
// Latency: source accept to o_dst_valid 2-3 destination cycles; destination accept to
// o_src_ready 2-3 source cycles.
// Reset: each side's reset must be synchronous to that side's clock (a flop of its
// domain): it gates o_src_ready / o_dst_valid combinationally. A reset that clears a set
// request toggle while the destination runs makes a spurious word, and a destination
// reset that clears a set acknowledge makes one unless the source toggle is cleared
// before the destination leaves reset; the user orders the two resets (ri_ras_top).
module ri_hs_cdc #(
    parameter int unsigned WIDTH = 32
) (
    // source domain
    input  logic             i_src_clk,    // source clock
    input  logic             i_src_rst_n,  // source synchronous reset, active low
    input  logic             i_src_valid,  // word offered
    output logic             o_src_ready,  // no word in flight: accept
    input  logic [WIDTH-1:0] i_src_data,   // word
    // destination domain
    input  logic             i_dst_clk,    // destination clock
    input  logic             i_dst_rst_n,  // destination synchronous reset, active low
    output logic             o_dst_valid,  // word available
    input  logic             i_dst_ready,  // destination takes the word
    output logic [WIDTH-1:0] o_dst_data    // word, stable while o_dst_valid
);

  // source side
  logic             req_tgl_r;
  logic             req_tgl_nxt;
  logic             ack_tgl_src;
  logic [WIDTH-1:0] data_r;
  logic             src_fire;
  // destination side
  logic             req_tgl_dst;
  logic             ack_tgl_r;
  logic             ack_tgl_nxt;
  logic             dst_fire;

  // ------------------------------------------------------------ source
  assign o_src_ready = i_src_rst_n && (req_tgl_r == ack_tgl_src);
  assign src_fire    = i_src_valid && o_src_ready;

  always_comb begin
    req_tgl_nxt = req_tgl_r;
    if (src_fire) begin
      req_tgl_nxt = !req_tgl_r;
    end
  end

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      req_tgl_r <= 1'b0;
    end else begin
      req_tgl_r <= req_tgl_nxt;
    end
  end

  // Held from acceptance until the acknowledge returns.
  always_ff @(posedge i_src_clk) begin
    if (src_fire) begin
      data_r <= i_src_data;
    end
  end

  ri_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (ack_tgl_r),
      .o_q    (ack_tgl_src)
  );

  // ------------------------------------------------------------ destination
  ri_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (req_tgl_r),
      .o_q    (req_tgl_dst)
  );

  assign o_dst_valid = i_dst_rst_n && (req_tgl_dst != ack_tgl_r);
  assign dst_fire    = o_dst_valid && i_dst_ready;
  assign o_dst_data  = data_r;

  always_comb begin
    ack_tgl_nxt = ack_tgl_r;
    if (dst_fire) begin
      ack_tgl_nxt = !ack_tgl_r;
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      ack_tgl_r <= 1'b0;
    end else begin
      ack_tgl_r <= ack_tgl_nxt;
    end
  end

  // ------------------------------------------------------------ parameter checks
  if (WIDTH < 1) begin : g_width_check
    $error("ri_hs_cdc: WIDTH must be at least 1");
  end

`ifndef SYNTHESIS
  // The properties hold from the first time both sides were in reset together: before
  // that the toggles start unknown (each side's reset may be a flop of its domain that is
  // itself still settling after power-up).
  logic both_rst_seen;
  initial both_rst_seen = 1'b0;
  always @(posedge i_src_clk) begin
    if (!i_src_rst_n && !i_dst_rst_n) begin
      both_rst_seen <= 1'b1;
    end
  end
  // Source: an offered word stays offered and unchanged until accepted.
  a_src_hold :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n || !both_rst_seen)
    i_src_valid && !o_src_ready |=> i_src_valid && $stable(
      i_src_data
  ))
  else $error("ri_hs_cdc: source word changed before acceptance");
  // Source register stable while a word is in flight.
  a_src_stable :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n || !both_rst_seen)
    !o_src_ready |=> $stable(
      data_r
  ))
  else $error("ri_hs_cdc: word changed in flight");
  // Destination: the word stays valid and stable until taken.
  a_dst_hold :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n || !both_rst_seen)
    o_dst_valid && !i_dst_ready |=> o_dst_valid && $stable(
      o_dst_data
  ))
  else $error("ri_hs_cdc: destination word dropped or changed");
  // Reset order: a source reset clears a set request toggle only while the destination
  // side is in reset (sampled across the crossing, simulation only).
  a_src_rst_order :
  assert property (@(posedge i_src_clk) disable iff (!both_rst_seen)
    !i_src_rst_n && req_tgl_r |-> !i_dst_rst_n)
  else $error("ri_hs_cdc: request toggle cleared while the destination runs");
  // A taken word is not delivered again.
  a_dst_once :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n || !both_rst_seen)
    dst_fire |=> !o_dst_valid)
  else $error("ri_hs_cdc: word delivered twice");
`endif

endmodule
