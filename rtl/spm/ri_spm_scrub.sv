// ri_spm_scrub: scratchpad scrubber request generator. While i_en is high it raises a
// read request for the next word of the scratchpad every i_interval cycles: the first
// request i_interval cycles after enable, each later one i_interval cycles after the
// previous grant (interval 0 behaves as 1: back-to-back reads). The word address counts
// up through the whole scratchpad and wraps; it is kept while the scrubber is disabled.
// The read itself (correction, counting, logging) is done by the bank like any read.
// Handshake: o_valid/i_ready; o_addr is stable while o_valid waits. Dropping i_en
// withdraws a waiting request.
module ri_spm_scrub #(
    parameter int unsigned WA     = 15,  // word address bits
    parameter int unsigned INTV_W = 24   // interval bits
) (
    input  logic              i_clk,       // clock
    input  logic              i_rst_n,     // synchronous reset, active low
    // control
    input  logic              i_en,        // scrubber enabled
    input  logic [INTV_W-1:0] i_interval,  // cycles between reads
    // read request
    output logic              o_valid,     // read request
    input  logic              i_ready,     // request granted
    output logic [    WA-1:0] o_addr       // word address
);

  logic              valid_r;
  logic              valid_nxt;
  logic [INTV_W-1:0] cnt_r;
  logic [INTV_W-1:0] cnt_nxt;
  logic [    WA-1:0] addr_r;
  logic [    WA-1:0] addr_nxt;
  logic              grant;
  logic              due;

  assign grant = valid_r && i_ready;
  // The next request is due when the cycles elapsed reach the interval.
  assign due   = (cnt_r + 1'b1 >= i_interval);

  // ------------------------------------------------------------ interval counter
  always_comb begin
    cnt_nxt = cnt_r;
    if (!i_en) begin
      cnt_nxt = '0;
    end else if (grant) begin
      cnt_nxt = INTV_W'(1);
    end else if (!valid_r) begin
      cnt_nxt = due ? '0 : cnt_r + 1'b1;
    end
  end

  // ------------------------------------------------------------ request
  always_comb begin
    valid_nxt = valid_r;
    if (!i_en) begin
      valid_nxt = 1'b0;
    end else if (grant) begin
      valid_nxt = (i_interval <= INTV_W'(1));
    end else if (!valid_r) begin
      valid_nxt = due;
    end
  end

  // ------------------------------------------------------------ address
  always_comb begin
    addr_nxt = addr_r;
    if (grant) begin
      addr_nxt = addr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      cnt_r   <= '0;
      addr_r  <= '0;
    end else begin
      valid_r <= valid_nxt;
      cnt_r   <= cnt_nxt;
      addr_r  <= addr_nxt;
    end
  end

  assign o_valid = valid_r;
  assign o_addr  = addr_r;

  // ------------------------------------------------------------ parameter checks
  if (WA < 1 || INTV_W < 2) begin : g_param_check
    $error("ri_spm_scrub: WA must be at least 1 and INTV_W at least 2");
  end

`ifndef SYNTHESIS
  a_addr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_addr == $past(
      o_addr
  ))
  else $error("ri_spm_scrub: address changed while waiting");
  a_addr_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && i_ready |=> o_addr == $past(
      o_addr
  ) + 1'b1)
  else $error("ri_spm_scrub: address did not advance after a grant");
  a_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> !o_valid)
  else $error("ri_spm_scrub: request while disabled");
`endif

endmodule
