// ri_dma_realign: byte realigner. For each job (one row) it takes the row's source beats
// in order and emits the row's destination words: destination word j byte b is row byte
// j*NBY + b - dst_off, found in the pair {source beat, previous source beat} at byte
// offset (src_off - dst_off) mod NBY. A word carries byte strobes (first and last word
// of the row are partial) and per-64-bit-lane poison: a destination lane is poisoned when
// any of its strobed bytes came from a poisoned source lane.
// Handshakes: job i_job_valid/o_job_ready (popped with the row's last word), beats
// i_beat_valid/o_beat_ready, words o_word_valid/i_word_ready. Combinational (a byte
// shifter); the consumer registers the words. One beat per cycle; a row whose
// destination needs one word more than its source has beats takes one extra cycle.
module ri_dma_realign
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB   = CFG.WORD_BITS,
    localparam int unsigned NBY  = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned BW   = $clog2(NBY),
    localparam int unsigned LBY  = SUB_BITS / 8     // bytes per poison lane
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    // row jobs
    input  logic                   i_job_valid,
    output logic                   o_job_ready,
    input  dma_rjob_t              i_job,
    // source beats
    input  logic                   i_beat_valid,
    output logic                   o_beat_ready,
    input  logic      [    WB-1:0] i_beat_data,
    input  logic      [  NSUB-1:0] i_beat_poison,
    // destination words
    output logic                   o_word_valid,
    input  logic                   i_word_ready,
    output logic      [    WB-1:0] o_word_data,
    output logic      [   NBY-1:0] o_word_strb,
    output logic      [  NSUB-1:0] o_word_poison,
    output logic      [SPM_AW-1:0] o_word_addr,
    output logic                   o_word_last,
    output logic                   o_idle
);

  if (BW > OFFW || NBY < LBY) begin : g_bad_width
    $error("ri_dma_realign: beats of 8 to 32 bytes supported");
  end

  logic [BEATW-1:0] in_cnt_r;  // source beats consumed in the current row
  logic [BEATW-1:0] in_cnt_nxt;
  logic [BEATW-1:0] out_cnt_r;  // destination words emitted in the current row
  logic [BEATW-1:0] out_cnt_nxt;
  logic [   WB-1:0] prev_data_r;  // previous source beat of the row
  logic [  NBY-1:0] prev_pois_r;  // its per-byte poison

  logic             lower_first;  // dest word j uses source beats j and j+1
  logic [   BW-1:0] rot;  // byte offset into {beat, previous beat}
  logic             src_left;  // source beats remain in the row
  logic             tail_step;  // last word needs no new beat
  logic             beat_step;  // a source beat is consumed this cycle
  logic             produce;  // this step emits a word
  logic             step;  // the row advances this cycle
  logic             row_done;  // this step completes the row
  logic [  NBY-1:0] beat_pois;  // i_beat_poison per byte
  logic [ 2*WB-1:0] pair_data;
  logic [2*NBY-1:0] pair_pois;
  logic [   WB-1:0] shifted_data;
  logic [  NBY-1:0] shifted_pois;
  logic [  NBY-1:0] first_mask;
  logic [  NBY-1:0] last_mask;
  logic             first_word;
  logic             last_word;

  // ---------------------------------------------------------------- row control
  assign lower_first  = (i_job.src_off[BW-1:0] >= i_job.dst_off[BW-1:0]);
  assign rot          = i_job.src_off[BW-1:0] - i_job.dst_off[BW-1:0];
  assign src_left     = (in_cnt_r != i_job.src_beats);
  assign tail_step    = i_job_valid && !src_left && (out_cnt_r != i_job.dst_words);
  // With lower_first the first source beat only fills the previous-beat register.
  assign produce      = tail_step || (in_cnt_r != '0) || !lower_first;

  assign o_beat_ready = i_job_valid && src_left && (!produce || i_word_ready);
  assign beat_step    = o_beat_ready && i_beat_valid;
  assign o_word_valid = i_job_valid && produce && (tail_step || (src_left && i_beat_valid));
  assign step         = beat_step || (tail_step && i_word_ready);

  always_comb begin
    in_cnt_nxt  = in_cnt_r + BEATW'(beat_step);
    out_cnt_nxt = out_cnt_r + BEATW'(step && produce);
  end

  assign row_done    = step && (in_cnt_nxt == i_job.src_beats) && (out_cnt_nxt == i_job.dst_words);
  assign o_job_ready = row_done;
  assign o_idle      = (in_cnt_r == '0) && (out_cnt_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_cnt_r  <= '0;
      out_cnt_r <= '0;
    end else if (row_done) begin
      in_cnt_r  <= '0;
      out_cnt_r <= '0;
    end else if (step) begin
      in_cnt_r  <= in_cnt_nxt;
      out_cnt_r <= out_cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_step) begin
      prev_data_r <= i_beat_data;
      prev_pois_r <= beat_pois;
    end
  end

  // ---------------------------------------------------------------- byte shifter
  always_comb begin
    for (int b = 0; b < NBY; b++) begin
      beat_pois[b] = i_beat_poison[b/LBY];
    end
  end

  // On a tail step the upper half is beyond the row: those bytes are never strobed.
  assign pair_data    = {i_beat_data, prev_data_r};
  assign pair_pois    = {beat_pois, prev_pois_r};
  assign shifted_data = WB'(pair_data >> {rot, 3'b000});
  assign shifted_pois = NBY'(pair_pois >> rot);

  // ---------------------------------------------------------------- strobes, poison
  assign first_word   = (out_cnt_r == '0);
  assign last_word    = (out_cnt_r == i_job.dst_words - BEATW'(1));

  always_comb begin
    for (int b = 0; b < NBY; b++) begin
      first_mask[b] = !first_word || (BW'(b) >= i_job.dst_off[BW-1:0]);
      last_mask[b]  = !last_word || (BW'(b) <= i_job.dst_end[BW-1:0]);
    end
  end

  assign o_word_strb = first_mask & last_mask;
  assign o_word_data = shifted_data;

  always_comb begin
    for (int l = 0; l < NSUB; l++) begin
      o_word_poison[l] = |(shifted_pois[l*LBY+:LBY] & o_word_strb[l*LBY+:LBY]);
    end
  end

  assign o_word_addr = i_job.dst_word + SPM_AW'(out_cnt_r);
  assign o_word_last = last_word;

`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_job_valid && !o_job_ready |=> i_job_valid && $stable(
      i_job
  ));
  a_job_sizes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid |-> (i_job.src_beats != '0) && (i_job.dst_words != '0)
                    && (i_job.dst_words <= i_job.src_beats + BEATW'(1))
                    && (i_job.src_beats <= i_job.dst_words + BEATW'(1)));
  a_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_word_valid && !i_word_ready && tail_step |=> o_word_valid);
  a_no_strobe_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_valid |-> (o_word_strb != '0));
  a_counts_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid |-> (in_cnt_r <= i_job.src_beats) && (out_cnt_r <= i_job.dst_words));
`endif

endmodule
