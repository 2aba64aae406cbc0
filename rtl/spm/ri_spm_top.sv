// ri_spm_top: banked SECDED scratchpad with per-bank arbitration and a scrubber.
// Requester port i (ri_pkg SPM_P_*): i_req_valid/o_req_ready with a word address, write
// enable, data, byte strobes and per-sub-word poison. A read accepted in cycle t returns
// o_rsp_valid/o_rsp_rdata in t + SPM_RD_LAT, in request order per port, with no
// backpressure. Writes have no response. o_req_ready is combinational from i_req_valid
// and i_req_addr only (bank arbitration in the request cycle; write flag, strobes and
// i_csr reach it through registers); a request stays stable until it is accepted.
// Banks are word-interleaved (bank = low address bits); each bank (ri_spm_bank) holds
// one RAM per 64-bit sub-word, a read pipeline with SECDED correction, read-modify-write,
// a write-back queue and an error queue. The scrubber is the lowest-priority requester.
// Starvation counters (ri_spm_starve) promote a requester after starve_limit (i_csr,
// registered: in force one cycle later) waiting cycles; it then waits at most
// starve_limit + WAIT_EXTRA cycles in which its bank has error-queue room or it is known
// to read nothing. o_err: one uncorrectable-error report per cycle at most (round-robin
// over the banks' error queues, registered), none lost; info[19:16] names the requester
// (SPM_P_*, or SPM_P_SCRUB) whose read or read-modify-write found the word. o_ce: one
// pulse per corrected read (saturating count, one per cycle). o_inj_done: pulse per
// applied injection. o_wr_pend[p]: a write of port p may still raise an SPM_UE report
// (read-modify-write in flight, report queued or in o_err); from registers, high from the
// cycle after the grant to the cycle the report is in o_err.
module ri_spm_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB   = CFG.WORD_BITS,
    localparam int unsigned NBY  = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA   = spm_waddr_w(CFG),
    localparam int unsigned P    = SPM_PORTS
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // register fields: scrubber, starvation limit, error injection
    // The scratchpad reads only its own fields of the register struct.
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_t                       i_csr,
    /* verilator lint_on UNUSEDSIGNAL */
    // requester ports
    input  logic     [P-1:0]           i_req_valid,
    output logic     [P-1:0]           o_req_ready,
    input  logic     [P-1:0]           i_req_we,
    input  logic     [P-1:0][  WA-1:0] i_req_addr,
    input  logic     [P-1:0][  WB-1:0] i_req_wdata,
    input  logic     [P-1:0][ NBY-1:0] i_req_wstrb,
    input  logic     [P-1:0][NSUB-1:0] i_req_wpoison,
    output logic     [P-1:0]           o_rsp_valid,
    output logic     [P-1:0][  WB-1:0] o_rsp_rdata,
    output logic     [P-1:0][NSUB-1:0] o_rsp_poison,
    // reliability reports
    output err_evt_t                   o_err,
    output logic                       o_ce,
    output logic                       o_inj_done,
    // write error reports still to come, per port (completion waits for them)
    output logic     [P-1:0]           o_wr_pend
);

  localparam int unsigned N = SPM_REQS;
  localparam int unsigned NB = CFG.SPM_BANKS;
  localparam int unsigned BW = spm_bank_w(CFG);
  localparam int unsigned LA = WA - BW;
  localparam int unsigned DPW = SUB_BITS + 1;
  localparam int unsigned CWB = SUB_BITS + 1 + SUB_CHK;
  localparam int unsigned BYTE_SH = $clog2(NBY);
  localparam int unsigned LAT = SPM_RD_LAT;
  localparam int unsigned LIM_W = $bits(i_csr.starve_limit);
  localparam int unsigned INTV_W = $bits(i_csr.scrub_interval);
  localparam int unsigned CE_W = 8;  // pending corrected-read count
  localparam int unsigned BIDX_W = (NB > 1) ? $clog2(NB) : 1;
  localparam int unsigned IDX_W = $clog2(N);
  // Bank cycles lost after a grant (read-modify-write busy) and the resulting worst
  // wait once promoted: a busy bank, then every other promoted requester ahead once,
  // each followed by a read-modify-write.
  localparam int unsigned RMW_BUSY = 3;
  localparam int unsigned WAIT_EXTRA = RMW_BUSY + (N - 1) * (1 + RMW_BUSY);
  // SPM_UE detail field naming the requester (errors chapter, addr and info by class)
  localparam int unsigned INFO_PORT_LSB = 16;
  localparam int unsigned INFO_PORT_W = 4;

  // ------------------------------------------------------------ signals
  logic                                                   scrub_valid;
  logic                                                   scrub_ready;
  logic     [          WA-1:0]                            scrub_addr;

  logic     [           N-1:0]                            rq_valid;
  logic     [           N-1:0]                            rq_ready;
  logic     [           N-1:0]                            rq_we;
  logic     [           N-1:0]                            rq_rd;
  logic     [           N-1:0]                            rq_nord_r;
  logic     [           N-1:0]                            rq_nord_nxt;
  logic     [       LIM_W-1:0]                            starve_lim_r;
  logic     [           N-1:0][     WA-1:0]               rq_addr;
  logic     [           N-1:0][     LA-1:0]               rq_laddr;
  logic     [           N-1:0][     BW-1:0]               rq_bank;
  logic     [           N-1:0][    NBY-1:0]               rq_wstrb;
  logic     [           N-1:0][   NSUB-1:0][     CWB-1:0] rq_cw;
  logic     [           N-1:0]                            promoted;

  logic     [          NB-1:0][      N-1:0]               bank_req;
  logic     [          NB-1:0][      N-1:0]               bank_grant;
  logic     [          NB-1:0]                            bank_wr_grant;
  logic     [          NB-1:0]                            bank_inj;
  logic     [          NB-1:0][   NSUB-1:0][SUB_BITS-1:0] bank_ret_data;
  logic     [          NB-1:0][   NSUB-1:0]               bank_ret_poison;
  logic     [          NB-1:0]                            bank_ce;

  logic     [          NB-1:0]                            berr_valid;
  logic     [          NB-1:0]                            berr_ready;
  logic     [          NB-1:0]                            berr_scrub;
  logic     [          NB-1:0][     LA-1:0]               berr_addr;
  logic     [          NB-1:0][SUB_CHK-1:0]               berr_syn;
  logic     [          NB-1:0][        7:0]               berr_sub;
  logic     [          NB-1:0]                            berr_wr;
  logic     [          NB-1:0]                            bank_rd_room;
  logic     [          NB-1:0][  IDX_W-1:0]               berr_port;
  /* verilator lint_off UNUSEDSIGNAL */  // the scrubber's bit: it never writes
  logic     [          NB-1:0][      N-1:0]               bank_wr_pend;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                   err_wr_r;
  logic     [       IDX_W-1:0]                            err_port_r;
  logic     [      BIDX_W-1:0]                            err_sel;
  err_evt_t                                               err_r;
  err_evt_t                                               err_nxt;

  logic     [           P-1:0]                            rd_accept;
  logic     [           P-1:0][    LAT-1:0]               rsp_valid_r;
  logic     [           P-1:0][    LAT-1:0][      BW-1:0] rsp_bank_r;

  logic     [$clog2(NB+1)-1:0]                            ce_new;
  logic     [        CE_W-1:0]                            ce_pend_r;
  logic     [        CE_W-1:0]                            ce_pend_nxt;

  logic                                                   inj_enabled;
  logic                                                   inj_used_r;
  logic                                                   inj_used_nxt;
  logic                                                   inj_done_r;
  logic     [         CWB-1:0]                            inj_mask;

  // ------------------------------------------------------------ scrubber
  ri_spm_scrub #(
      .WA    (WA),
      .INTV_W(INTV_W)
  ) u_scrub (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_csr.scrub_en),
      .i_interval(i_csr.scrub_interval),
      .o_valid   (scrub_valid),
      .i_ready   (scrub_ready),
      .o_addr    (scrub_addr)
  );

  // ------------------------------------------------------------ requesters
  // Requester SPM_P_SCRUB is the scrubber (reads only); the others are the ports.
  always_comb begin
    rq_valid = {scrub_valid, i_req_valid};
    rq_we    = {1'b0, i_req_we};
    rq_addr  = {scrub_addr, i_req_addr};
    rq_wstrb = {{NBY{1'b0}}, i_req_wstrb};
    for (int unsigned k = 0; k < N; k++) begin
      rq_bank[k]  = rq_addr[k][BW-1:0];
      rq_laddr[k] = rq_addr[k][WA-1:BW];
    end
  end

  // A request reads the RAM when it is a read or writes part of a sub-word (the read half
  // of a read-modify-write): only such a request can raise an error report.
  always_comb begin
    for (int unsigned k = 0; k < N; k++) begin
      rq_rd[k] = !rq_we[k];
      for (int unsigned s = 0; s < NSUB; s++) begin
        rq_rd[k] = rq_rd[k] || (|rq_wstrb[k][s*8+:8] && !(&rq_wstrb[k][s*8+:8]));
      end
    end
  end

  // Known to read nothing: the request waited in the previous cycle as a write with no
  // partial sub-word. A request stays unchanged until accepted (a_nord_hold), so the
  // registered decode holds for it now; a bank without error-queue room may grant it
  // (ri_spm_bank). The decode of the request cycle itself never reaches the grant.
  assign rq_nord_nxt = rq_valid & ~rq_ready & ~rq_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_nord_r <= '0;
    end else begin
      rq_nord_r <= rq_nord_nxt;
    end
  end

  // The starvation limit is a static register field: registered here, so the promotion
  // compare starts from flip-flops; a new value is in force one cycle after it arrives.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_lim_r <= '0;
    end else begin
      starve_lim_r <= i_csr.starve_limit;
    end
  end

  // Write codewords are encoded per port, in parallel with the bank arbitration.
  for (genvar k = 0; k < N; k++) begin : g_port_enc
    for (genvar s = 0; s < NSUB; s++) begin : g_sub
      if (k < P) begin : g_port
        logic [    DPW-1:0] prot;
        logic [SUB_CHK-1:0] chk;
        assign prot = {i_req_wpoison[k][s], i_req_wdata[k][s*SUB_BITS+:SUB_BITS]};
        ri_secded_enc #(
            .DW(DPW)
        ) u_enc (
            .i_data (prot),
            .o_check(chk)
        );
        assign rq_cw[k][s] = {chk, prot};
      end else begin : g_scrub
        assign rq_cw[k][s] = '0;
      end
    end
  end

  ri_spm_starve #(
      .N    (N),
      .CNT_W(LIM_W)
  ) u_starve (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (rq_valid),
      .i_ready   (rq_ready),
      .i_limit   (starve_lim_r),
      .o_promoted(promoted)
  );

  // ------------------------------------------------------------ bank routing
  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      for (int unsigned k = 0; k < N; k++) begin
        bank_req[b][k] = rq_valid[k] && (rq_bank[k] == BW'(b));
      end
    end
  end

  always_comb begin
    rq_ready = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      rq_ready = rq_ready | bank_grant[b];
    end
  end

  assign o_req_ready = rq_ready[P-1:0];
  assign scrub_ready = rq_ready[SPM_P_SCRUB];

  // ------------------------------------------------------------ error injection
  // Armed for the scratchpad: the next granted write (every write with inj_every) gets
  // the mask in its first written sub-word; among banks granting a write in the same
  // cycle the lowest-numbered bank takes a single-shot injection. inj_used_r blocks a
  // second single shot until the register file clears inj_arm.
  assign inj_enabled = i_csr.inj_arm && (i_csr.inj_target == INJ_SPM)
                       && (i_csr.inj_every || !inj_used_r);
  // Mask bit i flips codeword bit i: data 0..63, poison 64, check bits 65..72. The
  // register field is zero-extended when narrower than the codeword.
  assign inj_mask = CWB'(i_csr.inj_mask);

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      bank_inj[b] = inj_enabled && bank_wr_grant[b];
      if (!i_csr.inj_every) begin
        for (int unsigned j = 0; j < b; j++) begin
          bank_inj[b] = bank_inj[b] && !bank_wr_grant[j];
        end
      end
    end
  end

  always_comb begin
    inj_used_nxt = inj_used_r;
    if (!i_csr.inj_arm) begin
      inj_used_nxt = 1'b0;
    end else if (bank_inj != '0 && !i_csr.inj_every) begin
      inj_used_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_used_r <= 1'b0;
      inj_done_r <= 1'b0;
    end else begin
      inj_used_r <= inj_used_nxt;
      inj_done_r <= (bank_inj != '0);
    end
  end

  assign o_inj_done = inj_done_r;

  // ------------------------------------------------------------ banks
  for (genvar b = 0; b < NB; b++) begin : g_bank
    ri_spm_bank #(
        .CFG(CFG)
    ) u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_req         (bank_req[b]),
        .i_promoted    (promoted),
        .i_req_we      (rq_we),
        .i_req_nord    (rq_nord_r),
        .i_req_addr    (rq_laddr),
        .i_req_cw      (rq_cw),
        .i_req_wstrb   (rq_wstrb),
        .o_grant       (bank_grant[b]),
        .o_wr_grant    (bank_wr_grant[b]),
        .i_inj_apply   (bank_inj[b]),
        .i_inj_mask    (inj_mask),
        .o_ret_data    (bank_ret_data[b]),
        .o_ret_poison  (bank_ret_poison[b]),
        .o_ce          (bank_ce[b]),
        .o_err_valid   (berr_valid[b]),
        .i_err_ready   (berr_ready[b]),
        .o_err_scrub   (berr_scrub[b]),
        .o_err_addr    (berr_addr[b]),
        .o_err_syndrome(berr_syn[b]),
        .o_err_sub     (berr_sub[b]),
        .o_err_wr      (berr_wr[b]),
        .o_err_port    (berr_port[b]),
        .o_rd_room     (bank_rd_room[b]),
        .o_wr_pend     (bank_wr_pend[b])
    );
  end

  // ------------------------------------------------------------ read responses
  // Fixed latency: the response leaves the return register of the bank that accepted
  // the read exactly LAT cycles after the accept, so responses stay in order per port.
  assign rd_accept = i_req_valid & o_req_ready & ~i_req_we;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
    end else begin
      for (int unsigned k = 0; k < P; k++) begin
        rsp_valid_r[k] <= {rsp_valid_r[k][LAT-2:0], rd_accept[k]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < P; k++) begin
      if (rd_accept[k]) begin
        rsp_bank_r[k][0] <= rq_bank[k];
      end
      for (int unsigned d = 1; d < LAT; d++) begin
        if (rsp_valid_r[k][d-1]) begin
          rsp_bank_r[k][d] <= rsp_bank_r[k][d-1];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      o_rsp_valid[k]  = rsp_valid_r[k][LAT-1];
      o_rsp_rdata[k]  = bank_ret_data[rsp_bank_r[k][LAT-1]];
      o_rsp_poison[k] = bank_ret_poison[rsp_bank_r[k][LAT-1]];
    end
  end

  // ------------------------------------------------------------ corrected-read count
  ri_popcount #(
      .WIDTH(NB)
  ) u_ce_count (
      .i_data (bank_ce),
      .o_count(ce_new)
  );

  always_comb begin
    logic [CE_W:0] sum;
    sum         = (CE_W + 1)'(ce_pend_r) + (CE_W + 1)'(ce_new) - (CE_W + 1)'(ce_pend_r != '0);
    ce_pend_nxt = sum[CE_W] ? '1 : sum[CE_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_pend_r <= '0;
    end else begin
      ce_pend_r <= ce_pend_nxt;
    end
  end

  assign o_ce = (ce_pend_r != '0);

  // ------------------------------------------------------------ error reports
  ri_rr_arb #(
      .N(NB)
  ) u_err_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (berr_valid),
      .i_advance  (1'b1),
      .o_grant    (berr_ready),
      .o_grant_idx(err_sel)
  );

  always_comb begin
    err_nxt = '0;
    err_nxt.valid = (berr_valid != '0);
    err_nxt.cls = ERR_SPM_UE;
    err_nxt.src = berr_scrub[err_sel] ? SRC_SCRUB : SRC_SPM;
    err_nxt.addr = AXI_AW'({berr_addr[err_sel], BW'(err_sel)}) << BYTE_SH;
    err_nxt.info = '0;
    err_nxt.info[INFO_PORT_LSB+:INFO_PORT_W] = INFO_PORT_W'(berr_port[err_sel]);
    err_nxt.info[15:8] = berr_syn[err_sel];
    err_nxt.info[7:0] = berr_sub[err_sel];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= err_nxt;
    end
  end

  assign o_err = err_r;

  // ------------------------------------------------------------ write reports pending
  // The report of a port's write in o_err keeps the port pending for that cycle; the
  // banks cover the read-modify-write in flight and the queued report, so the pending
  // flag is continuous from the cycle after the grant to the cycle after o_err.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_wr_r   <= 1'b0;
      err_port_r <= '0;
    end else begin
      err_wr_r   <= (berr_valid != '0) && berr_wr[err_sel];
      err_port_r <= berr_port[err_sel];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      o_wr_pend[k] = err_r.valid && err_wr_r && (err_port_r == IDX_W'(k));
      for (int unsigned b = 0; b < NB; b++) begin
        o_wr_pend[k] = o_wr_pend[k] || bank_wr_pend[b][k];
      end
    end
  end

  // ------------------------------------------------------------ parameter checks
  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("ri_spm_top: unsupported configuration");
  end
  if (NB < 2 || (1 << BW) != NB) begin : g_bank_check
    $error("ri_spm_top: SPM_BANKS must be a power of two of at least 2");
  end
  if (N != P + 1 || SPM_P_SCRUB != P) begin : g_req_check
    $error("ri_spm_top: the scrubber must be the requester after the ports");
  end
  if (LAT < 2) begin : g_lat_check
    $error("ri_spm_top: SPM_RD_LAT below 2 is not supported");
  end
  if (N > (1 << INFO_PORT_W) || IDX_W > INFO_PORT_W) begin : g_port_check
    $error("ri_spm_top: the report's requester field is too narrow");
  end
  if (SUB_CHK != 8 || WB % SUB_BITS != 0) begin : g_sub_check
    $error("ri_spm_top: sub-word layout must be 64 data, 1 poison, 8 check bits");
  end

`ifndef SYNTHESIS
  // Bounded wait: consecutive waiting cycles of each requester, checked against the
  // largest starvation limit in force (starve_lim_r) during the wait. A cycle in which the
  // bank lacks error-queue room and the request is not known to read nothing is not
  // counted (the bound is the arbitration's; the error-report merge sets the pace of
  // those cycles).
  logic [N-1:0][     15:0] sva_wait_r;
  logic [N-1:0][LIM_W-1:0] sva_lim_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < N; k++) begin
      if (!i_rst_n || !rq_valid[k] || rq_ready[k]) begin
        sva_wait_r[k] <= '0;
        sva_lim_r[k]  <= starve_lim_r;
      end else begin
        if (bank_rd_room[rq_bank[k]] || rq_nord_r[k]) begin
          sva_wait_r[k] <= sva_wait_r[k] + 1'b1;
        end
        if (starve_lim_r > sva_lim_r[k]) begin
          sva_lim_r[k] <= starve_lim_r;
        end
      end
    end
  end

  // Grants of each requester across the banks.
  logic [N-1:0][NB-1:0] sva_grant_by_req;
  always_comb begin
    for (int unsigned k = 0; k < N; k++) begin
      for (int unsigned b = 0; b < NB; b++) begin
        sva_grant_by_req[k][b] = bank_grant[b][k];
      end
    end
  end

  for (genvar k = 0; k < N; k++) begin : g_req_sva
    logic [LIM_W-1:0] lim_max;
    assign lim_max = (starve_lim_r > sva_lim_r[k]) ? starve_lim_r : sva_lim_r[k];
    a_bounded_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rq_valid[k] && !rq_ready[k] |-> 32'(sva_wait_r[k]) < 32'(lim_max) + WAIT_EXTRA)
    else $error("ri_spm_top: requester %0d waited beyond the starvation bound", k);
    // The registered read decode is only used while it still describes the request.
    a_nord_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rq_valid[k] && rq_nord_r[k] |-> !rq_rd[k])
    else $error("ri_spm_top: requester %0d changed its held write into one that reads", k);
    a_one_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sva_grant_by_req[k]))
    else $error("ri_spm_top: requester %0d granted by two banks", k);
  end

  for (genvar k = 0; k < P; k++) begin : g_port_sva
    a_rsp_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_accept[k] |-> ##LAT o_rsp_valid[k])
    else $error("ri_spm_top: port %0d response not at fixed latency", k);
    a_rsp_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid[k] |-> $past(
        rd_accept[k], LAT
    ))
    else $error("ri_spm_top: port %0d response without request", k);
    a_ready_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_ready[k] |-> i_req_valid[k])
    else $error("ri_spm_top: port %0d ready without request", k);
  end

  for (genvar b = 0; b < NB; b++) begin : g_bank_sva
    a_bank_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_grant[b]))
    else $error("ri_spm_top: bank %0d granted twice in a cycle", b);
    a_bank_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_grant[b] & ~bank_req[b]) == '0)
    else $error("ri_spm_top: bank %0d grant without request", b);
  end

  a_inj_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_csr.inj_every |-> $onehot0(bank_inj))
  else $error("ri_spm_top: single-shot injection applied twice");
  a_inj_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bank_inj != '0) |-> i_csr.inj_arm && i_csr.inj_target == INJ_SPM)
  else $error("ri_spm_top: injection while not armed for the scratchpad");
  a_err_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err.valid |-> o_err.cls == ERR_SPM_UE
                    && (o_err.src == SRC_SPM || o_err.src == SRC_SCRUB))
  else $error("ri_spm_top: malformed error report");
  for (genvar k = 0; k < P; k++) begin : g_pend_sva
    a_pend_report :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err.valid && err_wr_r && err_port_r == IDX_W'(k) |-> o_wr_pend[k])
    else $error("ri_spm_top: port %0d not pending while its write report is in o_err", k);
  end
  a_ce_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ce_pend_r != '0) && (ce_new == '0)
    |=> ce_pend_r == $past(
      ce_pend_r
  ) - 1'b1)
  else $error("ri_spm_top: corrected-read count did not drain");
`endif

endmodule
