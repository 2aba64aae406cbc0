// ri_ras_apb: APB4 subordinate front end in the APB clock domain. Each transfer becomes
// one register access (ras_req_t) offered to the request CDC; PREADY stays low until the
// core domain's response (ras_rsp_t) returns through the response CDC, so every
// transfer has at least one wait state. One access is in flight at a time.
// An access is offered only while the link is up (i_link_up: both CDCs out of their link
// reset and empty), and a response is taken only for the access this transfer issued.
// If the core domain is in reset when the transfer starts, or goes into reset while it
// waits, the transfer completes with PSLVERR and read data zero (the core reset starts a
// link reset that drops the access or its response, so the transfer never hangs).
// Handshakes: APB4 (setup, access with wait states); valid/ready toward both CDCs.
// Latency: setup phase to PREADY = request CDC + register file + response CDC, about
// 4-6 APB cycles at a 4:1 clock ratio; 2 cycles when the core is in reset.
// PPROT is accepted and ignored (every register is accessible at every protection level).
module ri_ras_apb
  import ri_ras_pkg::*;
(
    // APB clock and reset
    input  logic                  i_pclk,        // APB clock
    input  logic                  i_presetn,     // APB synchronous reset, active low
    // APB4 subordinate
    input  logic                  i_psel,        // select
    input  logic                  i_penable,     // access phase
    input  logic                  i_pwrite,      // 1 write, 0 read
    input  logic     [APB_AW-1:0] i_paddr,       // byte address
    input  logic     [APB_DW-1:0] i_pwdata,      // write data
    input  logic     [       3:0] i_pstrb,       // write byte strobes
    input  logic     [       2:0] i_pprot,       // protection type (ignored)
    output logic     [APB_DW-1:0] o_prdata,      // read data
    output logic                  o_pready,      // transfer complete
    output logic                  o_pslverr,     // transfer failed
    // core-domain state, synchronized into the APB domain
    input  logic                  i_core_alive,  // core domain out of reset
    input  logic                  i_link_up,     // link up: an access may be offered
    // request CDC source
    output logic                  o_req_valid,   // access offered
    input  logic                  i_req_ready,   // request CDC idle
    output ras_req_t              o_req,         // access
    // response CDC destination
    input  logic                  i_rsp_valid,   // response available
    output logic                  o_rsp_ready,   // response taken
    input  ras_rsp_t              i_rsp          // response
);

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,  // no transfer
    ST_WAIT = 2'd1,  // transfer started: issue the access, wait for its response
    ST_RESP = 2'd2   // response held: PREADY high in the access phase
  } apb_state_e;

  apb_state_e              state_r;
  apb_state_e              state_nxt;
  logic                    issued_r;  // the access of this transfer was accepted
  logic                    issued_nxt;
  logic                    slverr_r;
  logic                    slverr_nxt;
  logic       [APB_DW-1:0] prdata_r;
  logic       [APB_DW-1:0] prdata_nxt;
  logic                    abandon;  // core in reset: finish with PSLVERR
  logic                    rsp_take;

  logic                    unused_pprot;
  assign unused_pprot = ^i_pprot;

  // ------------------------------------------------------------ access and response
  assign abandon      = (state_r == ST_WAIT) && !i_core_alive && !(issued_r && i_rsp_valid);
  assign o_req_valid  = (state_r == ST_WAIT) && !issued_r && i_core_alive && i_link_up;
  assign o_rsp_ready  = (state_r == ST_WAIT) && issued_r;
  assign rsp_take     = o_rsp_ready && i_rsp_valid;

  // The APB manager holds address, direction and data for the whole transfer.
  assign o_req.addr   = i_paddr;
  assign o_req.write  = i_pwrite;
  assign o_req.wdata  = i_pwdata;
  assign o_req.strb   = i_pwrite ? i_pstrb : 4'b0000;

  // ------------------------------------------------------------ state
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (i_psel) begin
          state_nxt = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (rsp_take || abandon) begin
          state_nxt = ST_RESP;
        end
      end
      ST_RESP: begin
        if (i_psel && i_penable) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_comb begin
    issued_nxt = issued_r;
    if (state_r != ST_WAIT) begin
      issued_nxt = 1'b0;
    end else if (o_req_valid && i_req_ready) begin
      issued_nxt = 1'b1;
    end
  end

  always_comb begin
    slverr_nxt = slverr_r;
    prdata_nxt = prdata_r;
    if (rsp_take) begin
      slverr_nxt = i_rsp.error;
      prdata_nxt = i_rsp.rdata;
    end else if (abandon) begin
      slverr_nxt = 1'b1;
      prdata_nxt = '0;
    end
  end

  always_ff @(posedge i_pclk) begin
    if (!i_presetn) begin
      state_r  <= ST_IDLE;
      issued_r <= 1'b0;
      slverr_r <= 1'b0;
      prdata_r <= '0;
    end else begin
      state_r  <= state_nxt;
      issued_r <= issued_nxt;
      slverr_r <= slverr_nxt;
      prdata_r <= prdata_nxt;
    end
  end

  assign o_pready  = (state_r == ST_RESP);
  assign o_pslverr = (state_r == ST_RESP) && slverr_r;
  assign o_prdata  = prdata_r;

`ifndef SYNTHESIS
  // PREADY only in an access phase.
  a_ready_access :
  assert property (@(posedge i_pclk) disable iff (!i_presetn) o_pready |-> i_psel && i_penable)
  else $error("ri_ras_apb: PREADY outside an access phase");
  // At least one wait state: no PREADY in the first cycle of a transfer.
  a_wait_state :
  assert property (@(posedge i_pclk) disable iff (!i_presetn) state_r == ST_IDLE |-> !o_pready)
  else $error("ri_ras_apb: transfer completed without a wait state");
  // The manager keeps the transfer stable while PREADY is low.
  a_apb_stable :
  assert property (@(posedge i_pclk) disable iff (!i_presetn)
    i_psel && !o_pready |=> i_psel && $stable(
      {i_paddr, i_pwrite}
  ))
  else $error("ri_ras_apb: APB transfer changed before completion");
  // One access in flight: nothing is offered while a response is awaited.
  a_one_access :
  assert property (@(posedge i_pclk) disable iff (!i_presetn)
    o_req_valid |-> !issued_r && !i_rsp_valid)
  else $error("ri_ras_apb: second access while one is in flight");
  // Held until accepted, unless the core domain went into reset (the link then leaves
  // the up state and the offer is withdrawn).
  a_req_hold :
  assert property (@(posedge i_pclk) disable iff (!i_presetn)
    o_req_valid && !i_req_ready |=> (o_req_valid && $stable(
      o_req
  )) || !i_core_alive)
  else $error("ri_ras_apb: request changed before acceptance");
  // A response appears only while this transfer waits for the access it issued: the
  // link reset empties both CDCs before the link comes up, so no response of an earlier
  // access is ever pending.
  a_rsp_solicited :
  assert property (@(posedge i_pclk) disable iff (!i_presetn)
    i_rsp_valid |-> (state_r == ST_WAIT) && issued_r)
  else $error("ri_ras_apb: response for an access this transfer did not issue");
  a_state_legal :
  assert property (@(posedge i_pclk) disable iff (!i_presetn)
    state_r inside {ST_IDLE, ST_WAIT, ST_RESP})
  else $error("ri_ras_apb: illegal state");
`endif

endmodule
