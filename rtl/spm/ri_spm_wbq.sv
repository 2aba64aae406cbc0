// ri_spm_wbq: write-back queue of one scratchpad bank. An entry holds a word address,
// the corrected {poison, data} of each sub-word, the sub-words to rewrite, a flag for an
// uncorrectable word and a stale flag. A requester write granted to the bank (i_wr_mark)
// sets the stale flag of every entry of the same word: that write-back is then dropped,
// so a correction never overwrites newer data. The bank pops the head when it writes it
// back or when the head is stale (no RAM cycle needed).
// Address queries for the bank's read pipeline: o_q_live (a non-stale entry of the word
// is queued: its correction is pending), o_q_ue_live (a non-stale uncorrectable entry:
// the error was already reported) and o_q_ue (an uncorrectable entry, stale or not).
// Handshakes: push is accepted when not full or when the head pops in the same cycle
// (the caller checks o_full); pop only when o_head_valid. Latency: push to head one
// cycle; first-word fall-through from flops.
module ri_spm_wbq #(
    parameter int unsigned LA    = 11,  // bank-local word address bits
    parameter int unsigned NSUB  = 4,   // sub-words per word
    parameter int unsigned DPW   = 65,  // protected bits per sub-word {poison, data}
    parameter int unsigned DEPTH = 2    // entries
) (
    input  logic                     i_clk,         // clock
    input  logic                     i_rst_n,       // synchronous reset, active low
    // push from the read pipeline
    input  logic                     i_push,        // enqueue an entry
    input  logic [  LA-1:0]          i_push_addr,   // word address
    input  logic [NSUB-1:0][DPW-1:0] i_push_data,   // corrected {poison, data}
    input  logic [NSUB-1:0]          i_push_mask,   // sub-words to rewrite
    input  logic                     i_push_ue,     // the word had an uncorrectable sub-word
    // head
    output logic                     o_head_valid,  // an entry is queued
    output logic [  LA-1:0]          o_head_addr,
    output logic [NSUB-1:0][DPW-1:0] o_head_data,
    output logic [NSUB-1:0]          o_head_mask,
    output logic                     o_head_ue,
    output logic                     o_head_stale,  // drop instead of writing
    input  logic                     i_pop,         // head written back or dropped
    output logic                     o_full,        // DEPTH entries queued
    // stale marking: a requester write granted to the bank
    input  logic                     i_wr_mark,
    input  logic [  LA-1:0]          i_wr_addr,
    // address query
    input  logic [  LA-1:0]          i_q_addr,
    output logic                     o_q_live,      // non-stale entry of the word queued
    output logic                     o_q_ue_live,   // non-stale uncorrectable entry queued
    output logic                     o_q_ue         // uncorrectable entry, stale or not
);

  typedef struct packed {
    logic            ue;
    logic            stale;
    logic [NSUB-1:0] mask;
    logic [LA-1:0]   addr;
  } ctl_t;

  // Entry 0 is the head; a pop shifts the entries down by one.
  logic        [DEPTH-1:0]                    valid_r;
  logic        [DEPTH-1:0]                    valid_nxt;
  ctl_t        [DEPTH-1:0]                    ctl_r;
  ctl_t        [DEPTH-1:0]                    ctl_nxt;
  logic        [DEPTH-1:0][NSUB-1:0][DPW-1:0] data_r;
  logic        [DEPTH-1:0][NSUB-1:0][DPW-1:0] data_nxt;
  logic        [DEPTH-1:0]                    load;
  logic        [DEPTH-1:0]                    hit_wr;
  logic        [DEPTH-1:0]                    push_slot;
  ctl_t                                       push_ctl;
  int unsigned                                fill_after_pop;

  assign push_ctl.ue    = i_push_ue;
  assign push_ctl.stale = 1'b0;
  assign push_ctl.mask  = i_push_mask;
  assign push_ctl.addr  = i_push_addr;

  // ------------------------------------------------------------ stale marking
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      hit_wr[e] = valid_r[e] && i_wr_mark && (ctl_r[e].addr == i_wr_addr);
    end
  end

  // ------------------------------------------------------------ push slot
  // Entries held after this cycle's pop; the pushed entry lands right behind them.
  always_comb begin
    fill_after_pop = 0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      if (valid_r[e]) begin
        fill_after_pop = e + 1;
      end
    end
    if (i_pop && fill_after_pop != 0) begin
      fill_after_pop = fill_after_pop - 1;
    end
    for (int unsigned e = 0; e < DEPTH; e++) begin
      push_slot[e] = i_push && (fill_after_pop == e);
    end
  end

  // ------------------------------------------------------------ next state
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      valid_nxt[e]     = valid_r[e];
      ctl_nxt[e]       = ctl_r[e];
      data_nxt[e]      = data_r[e];
      load[e]          = 1'b0;
      ctl_nxt[e].stale = ctl_r[e].stale | hit_wr[e];
      if (i_pop) begin
        if (e + 1 < DEPTH) begin
          valid_nxt[e]     = valid_r[e+1];
          ctl_nxt[e]       = ctl_r[e+1];
          ctl_nxt[e].stale = ctl_r[e+1].stale | hit_wr[e+1];
          data_nxt[e]      = data_r[e+1];
          load[e]          = valid_r[e+1];
        end else begin
          valid_nxt[e] = 1'b0;
        end
      end
      if (push_slot[e]) begin
        valid_nxt[e] = 1'b1;
        ctl_nxt[e]   = push_ctl;
        data_nxt[e]  = i_push_data;
        load[e]      = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      ctl_r   <= '0;
    end else begin
      valid_r <= valid_nxt;
      ctl_r   <= ctl_nxt;
    end
  end

  // Datapath: loaded on a push or a shift only.
  for (genvar e = 0; e < DEPTH; e++) begin : g_data
    always_ff @(posedge i_clk) begin
      if (load[e]) begin
        data_r[e] <= data_nxt[e];
      end
    end
  end

  // ------------------------------------------------------------ outputs
  assign o_head_valid = valid_r[0];
  assign o_head_addr  = ctl_r[0].addr;
  assign o_head_data  = data_r[0];
  assign o_head_mask  = ctl_r[0].mask;
  assign o_head_ue    = ctl_r[0].ue;
  assign o_head_stale = ctl_r[0].stale;
  assign o_full       = valid_r[DEPTH-1];

  always_comb begin
    o_q_live    = 1'b0;
    o_q_ue_live = 1'b0;
    o_q_ue      = 1'b0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      if (valid_r[e] && ctl_r[e].addr == i_q_addr) begin
        o_q_live    = o_q_live | !ctl_r[e].stale;
        o_q_ue_live = o_q_ue_live | (ctl_r[e].ue & !ctl_r[e].stale);
        o_q_ue      = o_q_ue | ctl_r[e].ue;
      end
    end
  end

  // ------------------------------------------------------------ parameter checks
  if (DEPTH < 1 || NSUB < 1 || LA < 1) begin : g_param_check
    $error("ri_spm_wbq: DEPTH, NSUB and LA must be at least 1");
  end

`ifndef SYNTHESIS
  // Valid entries are contiguous from the head.
  a_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((valid_r + 1'b1) & valid_r) == '0)
  else $error("ri_spm_wbq: entries not contiguous");
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full || i_pop)
  else $error("ri_spm_wbq: push into a full queue");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid)
  else $error("ri_spm_wbq: pop from an empty queue");
  a_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_push_mask != '0)
  else $error("ri_spm_wbq: entry without sub-words to rewrite");
  // A granted write marks the queued entries of its word before they can be written.
  a_stale_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_mark && o_head_valid && o_head_addr == i_wr_addr && !i_pop |=> o_head_stale)
  else $error("ri_spm_wbq: write did not mark the queued write-back stale");
`endif

endmodule
