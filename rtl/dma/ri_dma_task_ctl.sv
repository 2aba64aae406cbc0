// ri_dma_task_ctl: task control of one DMA task port (load or store, parameter DIR).
// Takes a dma_task_t on i_task_valid/o_task_ready when the port has no task and i_abort
// was low in the previous cycle (o_task_ready is a function of registers only). The
// task is registered; the row walk (ri_dma_rowgen) takes the start addresses from the
// port at acceptance and walks from the next cycle on the registered task's other fields.
// The task ends when every row was walked and its path is empty (i_path_busy low) or,
// while i_abort is high, when its path has nothing outstanding (i_path_drained): o_flush
// pulses in that cycle and o_done pulses one cycle later with o_result, the first error
// offered on i_err_* while the task was active and the poisoned lanes counted from
// i_poison_lanes (registered first, so the scratchpad grant that decides them reaches
// no wide adder in its cycle; o_result adds the last cycle's lanes from that register).
// o_active: a task is accepted and not yet done.
module ri_dma_task_ctl
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_dma_pkg::*;
#(
    parameter cfg_t        CFG = CFG_VISION,
    parameter logic        DIR = 1'b0,        // 0 load port, 1 store port
    parameter int unsigned PLW = 3            // width of i_poison_lanes
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // task port
    input  logic                   i_task_valid,
    output logic                   o_task_ready,
    input  dma_task_t              i_task,
    output logic                   o_done,
    output dma_done_t              o_result,
    output logic                   o_active,
    input  logic                   i_abort,
    // row stream to the port's path
    output logic                   o_row_valid,
    input  logic                   i_row_ready,
    output dma_row_t               o_row,
    // path status
    input  logic                   i_path_busy,
    input  logic                   i_path_drained,
    output logic                   o_flush,
    // errors and poison of the port's path (this cycle)
    input  logic                   i_err_valid,
    input  logic      [       3:0] i_err_cls,
    input  logic      [AXI_AW-1:0] i_err_addr,
    input  logic      [   PLW-1:0] i_poison_lanes
);

  logic                active_r;  // a task is accepted and not yet done
  logic                abort_r;  // i_abort of the previous cycle
  logic                start_r;  // first cycle of the task (the row walk's first row)
  logic                done_r;
  dma_task_t           task_r;
  dma_done_t           result_r;
  dma_done_t           result_nxt;
  logic      [PLW-1:0] pend_r;  // poisoned lanes of the previous cycle, not yet counted
  logic                accept;
  logic                finish;  // the task ends this cycle (completed or drained)
  logic                row_busy;

  // Ready is a function of registers only. The command processor never offers a task
  // in a cycle it holds the abort (both come from its state register), which the
  // assertion below checks, so a task is never accepted during an abort.
  assign o_task_ready = !active_r && !abort_r;
  assign accept       = i_task_valid && o_task_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      abort_r  <= 1'b0;
      start_r  <= 1'b0;
      done_r   <= 1'b0;
    end else begin
      abort_r <= i_abort;
      start_r <= accept;
      done_r  <= finish;
      if (accept) begin
        active_r <= 1'b1;
      end else if (finish) begin
        active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      task_r <= i_task;
    end
  end

  // Completed: every row walked and the path empty. Aborted: nothing outstanding.
  always_comb begin
    finish = 1'b0;
    if (active_r && !start_r) begin
      if (i_abort) begin
        finish = i_path_drained;
      end else begin
        finish = !row_busy && !i_path_busy;
      end
    end
  end

  // The path is emptied at the end of every task (only an abort leaves state behind).
  assign o_flush = finish;

  ri_dma_rowgen #(
      .CFG(CFG)
  ) u_rowgen (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (accept),
      .i_start_ext(i_task.ext_addr),
      .i_start_spm(i_task.spm_addr),
      .i_task     (task_r),
      .i_stop     (i_abort),
      .o_busy     (row_busy),
      .o_row_valid(o_row_valid),
      .i_row_ready(i_row_ready),
      .o_row      (o_row)
  );

  // ---------------------------------------------------------------- task result
  always_comb begin
    result_nxt = result_r;
    if (accept) begin
      result_nxt = '0;
    end else begin
      if (active_r && i_err_valid && (result_r.err_cls == ERR_NONE)) begin
        result_nxt.err_cls  = i_err_cls;
        result_nxt.err_addr = i_err_addr;
      end
      // pend_r is zero except in the cycle after a counted one, so the count stays whole
      // after the task ends
      result_nxt.poison_count = result_r.poison_count + 32'(pend_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r <= '0;
      pend_r   <= '0;
    end else begin
      result_r <= result_nxt;
      pend_r   <= (active_r && !accept) ? i_poison_lanes : '0;
    end
  end

  assign o_done = done_r;
  always_comb begin
    o_result              = result_r;
    o_result.poison_count = result_r.poison_count + 32'(pend_r);
  end
  assign o_active = active_r;

`ifndef SYNTHESIS
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> !done_r);
  a_no_task_in_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_task_valid |-> !i_abort);
  a_port_dir :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_task_valid |-> (i_task.dir == DIR));
  a_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !active_r);
  a_task_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r && !start_r |-> $stable(
      task_r
  ));
  a_err_cls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid |-> (i_err_cls != ERR_NONE));
`endif

endmodule
