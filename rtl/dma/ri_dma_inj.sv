// ri_dma_inj: INJ_FIFO injection of the DMA engine's parity-protected storage. Two
// ri_fifo_inj cells cover IDs 21..28 (FID_LOAD first) and 31..33 (FID_CREQ first); the
// write strobes of each storage come in by name, the flips leave as vectors indexed like
// the unit's parity vectors (ri_dma_pkg fid_of). Storage of one field (IDs 24..28 and
// 31..33) drives both strobes and takes o_flip_one, the OR of both flips, so either
// value of the field bit reaches it. o_inj_done ORs the single-shot pulses of both cells
// and of the read-data injection (the targets exclude each other).
// Latency: flips combinational from the strobes in the write cycle; o_inj_done one cycle.
module ri_dma_inj
  import ri_pkg::*;
  import ri_dma_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  csr_t            i_csr,
    // write strobes, by storage
    input  logic            i_rob_land,        // 21 data: a load beat lands in the ROB
    input  logic            i_trk_push,        // 21 control: a load AR grant (tracker push)
    input  logic            i_wb_push,         // 22: W buffer push
    input  logic            i_fb_push,         // 23: fetch return buffer push
    input  logic            i_row_push,        // 24: store read-row push
    input  logic            i_ld_job_push,     // 25: load realigner job push
    input  logic            i_st_job_push,     // 25: store realigner job push
    input  logic            i_srsp_push,       // 26: store response FIFO push
    input  logic            i_btrk_push,       // 27: B tracker push (store AW grant)
    input  logic            i_wo_push,         // 28: W-order push (any AW grant)
    input  logic            i_creq_push,       // 31: client request FIFO push
    input  logic            i_cplb_push,       // 32: completion B buffer write
    input  logic            i_wdog_push,       // 33: issue-time push (any AR or AW grant)
    input  logic            i_rdata_inj_done,  // read-data injection applied
    // flips, index f = FIFO ID fid_of(f)
    output logic [NFID-1:0] o_flip_data,
    output logic [NFID-1:0] o_flip_ctrl,
    output logic [NFID-1:0] o_flip_one,        // flip of a storage with one field
    output logic            o_inj_done
);

  logic [NFID-1:0] wr_data;
  logic [NFID-1:0] wr_ctrl;
  logic            done_a;
  logic            done_b;

  always_comb begin
    wr_data           = '0;
    wr_data[FI_LOAD]  = i_rob_land;
    wr_data[FI_STORE] = i_wb_push;
    wr_data[FI_FETCH] = i_fb_push;
    wr_data[FI_ROW]   = i_row_push;
    wr_data[FI_RALN]  = i_ld_job_push || i_st_job_push;
    wr_data[FI_SRSP]  = i_srsp_push;
    wr_data[FI_BTRK]  = i_btrk_push;
    wr_data[FI_WORD]  = i_wo_push;
    wr_data[FI_CREQ]  = i_creq_push;
    wr_data[FI_CPLB]  = i_cplb_push;
    wr_data[FI_WDOG]  = i_wdog_push;
    wr_ctrl           = wr_data;
    wr_ctrl[FI_LOAD]  = i_trk_push;
  end

  ri_fifo_inj #(
      .N   (NFID_A),
      .BASE(FID_LOAD)
  ) u_inj_a (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_csr      (i_csr),
      .i_wr_data  (wr_data[NFID_A-1:0]),
      .i_wr_ctrl  (wr_ctrl[NFID_A-1:0]),
      .o_flip_data(o_flip_data[NFID_A-1:0]),
      .o_flip_ctrl(o_flip_ctrl[NFID_A-1:0]),
      .o_inj_done (done_a)
  );

  ri_fifo_inj #(
      .N   (NFID_B),
      .BASE(FID_CREQ)
  ) u_inj_b (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_csr      (i_csr),
      .i_wr_data  (wr_data[NFID-1:NFID_A]),
      .i_wr_ctrl  (wr_ctrl[NFID-1:NFID_A]),
      .o_flip_data(o_flip_data[NFID-1:NFID_A]),
      .o_flip_ctrl(o_flip_ctrl[NFID-1:NFID_A]),
      .o_inj_done (done_b)
  );

  assign o_flip_one = o_flip_data | o_flip_ctrl;
  assign o_inj_done = i_rdata_inj_done || done_a || done_b;

  if (FID_STORE != fid_of(
          FI_STORE
      ) || FID_FETCH != fid_of(
          FI_FETCH
      ) || FID_ROW != fid_of(
          FI_ROW
      ) || FID_RALN != fid_of(
          FI_RALN
      ) || FID_SRSP != fid_of(
          FI_SRSP
      ) || FID_BTRK != fid_of(
          FI_BTRK
      ) || FID_WORD != fid_of(
          FI_WORD
      ) || FID_CPLB != fid_of(
          FI_CPLB
      ) || FID_WDOG != fid_of(
          FI_WDOG
      ) || NFID != FI_WDOG + 1) begin : g_bad_fid
    $error("ri_dma_inj: the unit's FIFO IDs must be consecutive in their two groups");
  end

`ifndef SYNTHESIS
  // One ID is named at a time, so the two cells never flip in one cycle.
  a_one_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((o_flip_one[NFID_A-1:0] != '0) && (o_flip_one[NFID-1:NFID_A] != '0)));
  a_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_rdata_inj_done, done_a, done_b}
  ));
`endif

endmodule
