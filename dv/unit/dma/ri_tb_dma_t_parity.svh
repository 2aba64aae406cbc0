// ri_tb_dma_t_parity: tests parity and parity_fatal, written from the DMA chapter (FIFO
// parity, Task interface) and the errors chapter (Internal FIFO parity). Each case arms a
// single-shot INJ_FIFO injection (inj_mask[4:0] the ID, inj_mask[5] the field) with no
// traffic in flight, starts a task whose first write into the named storage takes the
// flipped parity, and checks: exactly one report (source DMA, address 0, info = {control,
// 3'b0, ID}, class FIFO_DATA, FIFO_CTRL or, for IDs 27 and 28, CTRL_PAR), one o_inj_done
// pulse, the task's result class, and the outcome the chapter gives the failing entry.
// The bench plays the command processor: a FIFO_CTRL report raises i_abort 3 cycles
// later and holds it until o_idle; a CTRL_PAR report raises it for good (fatal), and the
// case ends with a reset. The register file's clearing of ARM on o_inj_done is modelled.
//   parity        21 data (reorder-buffer lane 0 written poisoned), 21 control (read
//                 tracker: no beat written, abort), 22 data (first W beat lane 0 on
//                 WPOISON), 22 control (first W beat without strobes, abort), 24 (read
//                 row held: no scratchpad read, no AW, abort), 25 load (job held: no
//                 scratchpad write, abort), 25 store (job held: no AW, abort), 26 (lane 0
//                 of the first response: every external lane taking its bytes on
//                 WPOISON), single-field IDs with both values of inj_mask[5]; then clean
//                 load and store rounds on both ports (the paths were left empty)
//   parity_fatal  27 (B tracker: the store still takes every B and ends with CTRL_PAR),
//                 28 (W-order head: no W beat leaves, a load running beside it still
//                 drains with every R beat taken, the store never ends, o_hung rises past
//                 DRAIN_LIMIT); each followed by a reset and a clean round
// ID 23 (descriptor-fetch buffer) needs the fetch client, which this bench ties off.

typedef enum int {
  PM_NONE,
  PM_ROB_DATA,
  PM_ROB_CTRL,
  PM_WB_DATA,
  PM_WB_CTRL,
  PM_ROW,
  PM_RALN_LD,
  PM_RALN_ST,
  PM_SRSP,
  PM_BTRK,
  PM_WORD
} par_mode_e;

par_mode_e   par_mode;
bit          par_marked;  // the injected entry was identified
bit          par_w_lane0;  // the current W beat carries the W-buffer lane injection
bit          allow_hung;
bit          cp_fatal;  // a CTRL_PAR report was seen
bit          cp_abort_req;  // a FIFO_CTRL report was seen
int unsigned par_exp_id;
bit          par_exp_ctrl;
int unsigned par_port;  // path whose result the report belongs to (0 load, 1 store)
int unsigned par_reps;  // parity reports of the current case
int unsigned par_rep_cyc;  // cycle of the last parity report
int unsigned par_inj_dones;
int unsigned par_spm_rd;  // scratchpad reads, writes, AW and W of the current case
int unsigned par_spm_wr;
int unsigned par_aw;
int unsigned par_w;
int unsigned par_w_after_rep;  // W handshakes after the report (ID 28)
int unsigned par_rbeats_after_rep;  // R handshakes after the report (ID 28)

// ---------------------------------------------------------------- bench hooks
task automatic par_report();
  logic [31:0] info_exp;
  logic [ 3:0] cls_exp;
  par_reps++;
  par_rep_cyc = cyc;
  info_exp    = {23'd0, par_exp_ctrl, 3'd0, 5'(par_exp_id)};
  cls_exp     = !par_exp_ctrl ? ERR_FIFO_DATA :
                (par_exp_id == 23 || par_exp_id == 27 || par_exp_id == 28) ? ERR_CTRL_PAR :
                ERR_FIFO_CTRL;
  if (par_mode == PM_NONE) fail($sformatf("parity report class %0d without an injection", err.cls));
  if (err.src != SRC_DMA) fail($sformatf("parity report source %0d", err.src));
  if (err.addr != '0) fail($sformatf("parity report address %h", err.addr));
  if (err.info != info_exp)
    fail($sformatf("parity report info %h, expected %h", err.info, info_exp));
  if (err.cls != cls_exp) fail($sformatf("parity report class %0d, expected %0d", err.cls, cls_exp));
  n_err_evt[par_port]++;
  if (err.cls == ERR_CTRL_PAR) cp_fatal = 1'b1;
  if (err.cls == ERR_FIFO_CTRL) cp_abort_req = 1'b1;
endtask

// the register file clears INJ_CTRL.ARM when a single shot is applied
task automatic par_inj_done();
  par_inj_dones++;
  csr.inj_arm = 1'b0;
endtask

// first load beat after arming: its lane 0 lands with flipped parity
task automatic par_on_r(input logic [AXI_AW-1:0] ba);
  if (par_mode == PM_ROB_DATA && !par_marked && rid != AXI_ID_FETCH) begin
    par_marked = 1'b1;
    xpois_ext[ba>>3] = 1'b1;
  end
  if (par_mode == PM_WORD && par_reps != 0) par_rbeats_after_rep++;
endtask

// first scratchpad read after arming: its response lane 0 is written with flipped parity
task automatic par_on_spm_rd(input int unsigned a);
  par_spm_rd++;
  if (par_mode == PM_SRSP && !par_marked) begin
    par_marked = 1'b1;
    xpois_spm[a>>3] = 1'b1;
  end
endtask

task automatic par_on_spm_wr();
  par_spm_wr++;
endtask

task automatic par_on_aw();
  par_aw++;
endtask

task automatic par_on_w();
  par_w++;
  if (par_mode == PM_WORD && par_reps != 0) par_w_after_rep++;
  par_w_lane0 = 1'b0;
  if ((par_mode == PM_WB_DATA || par_mode == PM_WB_CTRL) && !par_marked) begin
    par_marked = 1'b1;
    if (par_mode == PM_WB_DATA) par_w_lane0 = 1'b1;
    if (par_mode == PM_WB_CTRL && wstrb != '0)
      fail($sformatf("W beat with a failing strobe field left with strobes %h", wstrb));
  end
endtask

// ---------------------------------------------------------------- command processor
// FIFO_CTRL: abort 3 cycles after the report, held until o_idle. CTRL_PAR: abort for good.
task automatic cp_model();
  forever begin
    @(posedge clk);
    if ((cp_abort_req || cp_fatal) && !abort) begin
      repeat (2) @(posedge clk);
      @(negedge clk);
      task_aborted[0] = task_aborted[0] || task_active[0];
      task_aborted[1] = task_aborted[1] || task_active[1];
      abort = 1'b1;
      if (!cp_fatal) begin
        #2;
        while (idle !== 1'b1 && !cp_fatal) begin
          @(negedge clk);
          #2;
        end
        if (!cp_fatal) begin
          @(negedge clk);
          abort        = 1'b0;
          cp_abort_req = 1'b0;
        end
      end
    end
  end
endtask

// ---------------------------------------------------------------- helpers
// a task of two rows of at least three beats in its port's region, rows starting on beat
// boundaries, so that no external beat or scratchpad word is read for both rows (the
// injected lane is tracked by address)
function automatic dma_task_t par_task(input bit dir);
  dma_task_t   t;
  int unsigned span;
  t                  = '0;
  t.dir              = dir;
  t.row_bytes        = 16'(3 * NBY + $urandom_range(0, 6 * NBY));
  span               = (int'(t.row_bytes) + NBY - 1) / NBY * NBY;
  t.rows             = 16'd2;
  t.planes           = 16'd1;
  t.ext_row_stride   = 32'(span + NBY * $urandom_range(0, 2));
  t.ext_plane_stride = 32'(2) * t.ext_row_stride;
  t.spm_row_stride   = SPM_AW'(span + NBY * $urandom_range(0, 2));
  t.spm_plane_stride = SPM_AW'(2) * t.spm_row_stride;
  t.spm_addr         = SPM_AW'((dir ? CFG.SPM_BYTES / 2 : 0) + NBY * $urandom_range(0, 15));
  t.ext_addr         = (dir ? 40'h13_0000_0000 : 40'h12_0000_0000) +
      AXI_AW'($urandom_range(0, 4095) * 4096) + AXI_AW'(NBY * $urandom_range(0, 3));
  return t;
endfunction

task automatic par_arm(input int unsigned id, input bit field);
  par_exp_id    = id;
  par_marked    = 1'b0;
  par_reps      = 0;
  par_inj_dones = 0;
  par_spm_rd    = 0;
  par_spm_wr    = 0;
  par_aw        = 0;
  par_w         = 0;
  par_w_after_rep = 0;
  par_rbeats_after_rep = 0;
  @(negedge clk);
  csr.inj_target = INJ_FIFO;
  csr.inj_every  = 1'b0;
  csr.inj_mask   = '0;
  csr.inj_mask[4:0] = 5'(id);
  csr.inj_mask[INJ_FIFO_CTRL_BIT] = field;
  csr.inj_arm    = 1'b1;
endtask

task automatic par_disarm();
  @(negedge clk);
  csr.inj_arm    = 1'b0;
  csr.inj_target = '0;
  csr.inj_mask   = '0;
  par_mode       = PM_NONE;
  xpois_ext.delete();
  xpois_spm.delete();
endtask

// the checks common to every case: one report, one o_inj_done, the result class
task automatic par_check(input string name, input int p, input logic [3:0] cls);
  dma_done_t res;
  res = p ? st_result : ld_result;
  if (par_reps != 1) fail($sformatf("%s: %0d parity reports, expected 1", name, par_reps));
  if (par_inj_dones != 1) fail($sformatf("%s: %0d o_inj_done pulses", name, par_inj_dones));
  if (res.err_cls != cls)
    fail($sformatf("%s: %s result class %0d, expected %0d", name, port_name(p), res.err_cls, cls));
  $display("parity: %s: %0d report, result class %0d, %0d scratchpad reads / %0d writes, %0d AW, %0d W",
           name, par_reps, res.err_cls, par_spm_rd, par_spm_wr, par_aw, par_w);
endtask

// one case on one port: arm, run the task (ends by completion or by the modelled abort)
task automatic par_case(input string name, input par_mode_e mode, input int unsigned id,
                        input bit field, input bit ctrl_rep, input bit dir,
                        input logic [3:0] cls);
  dma_task_t t;
  par_mode     = mode;
  par_exp_ctrl = ctrl_rep;
  par_port     = dir;
  par_arm(id, field);
  t = par_task(dir);
  start_task(t);
  // the result the chapter gives the failing entry (build_model set the clean one)
  foreach (cls_ok[dir][i]) cls_ok[dir][i] = 1'b0;
  cls_ok[dir][cls] = 1'b1;
  wait_done(dir);
  repeat (5) @(posedge clk);
  par_check(name, dir, cls);
  par_disarm();
  repeat (3) @(posedge clk);
endtask

// reset the DUT and the bench's bus models (after a fatal error)
task automatic bench_reset();
  @(negedge clk);
  rst_n = 1'b0;
  abort = 1'b0;
  ld_valid = 1'b0;
  st_valid = 1'b0;
  rb_q.delete();
  aw_q.delete();
  b_q.delete();
  srsp_q.delete();
  r_hold = 1'b0;
  b_hold = 1'b0;
  rd_out = 0;
  wr_out = 0;
  foreach (rd_out_id[i]) rd_out_id[i] = 0;
  task_active = '{1'b0, 1'b0};
  cp_fatal = 1'b0;
  cp_abort_req = 1'b0;
  ar_wait = 1'b0;
  aw_wait = 1'b0;
  w_wait = 1'b0;
  sw_wait = 1'b0;
  sr_wait = 1'b0;
  repeat (5) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  allow_hung = 1'b0;  // o_hung stays until reset
  repeat (2) @(posedge clk);
endtask

// ---------------------------------------------------------------- tests
task automatic t_parity();
  allow_err = 1'b1;
  fork
    cp_model();
  join_none
  for (int rep = 0; rep < 2; rep++) begin
    // reorder-buffer beats and read trackers (21)
    par_case("21 data", PM_ROB_DATA, 21, 1'b0, 1'b0, 1'b0, ERR_FIFO_DATA);
    if (!par_marked) fail("21 data: no load beat");
    par_case("21 control", PM_ROB_CTRL, 21, 1'b1, 1'b1, 1'b0, ERR_FIFO_CTRL);
    if (par_spm_wr != 0) fail($sformatf("21 control: %0d scratchpad writes", par_spm_wr));
    // W buffer (22)
    par_case("22 data", PM_WB_DATA, 22, 1'b0, 1'b0, 1'b1, ERR_FIFO_DATA);
    if (!par_marked) fail("22 data: no W beat");
    par_case("22 control", PM_WB_CTRL, 22, 1'b1, 1'b1, 1'b1, ERR_FIFO_CTRL);
    if (!par_marked) fail("22 control: no W beat");
    // read-row FIFO (24): the row is never read
    par_case("24", PM_ROW, 24, 1'(rep), 1'b1, 1'b1, ERR_FIFO_CTRL);
    if (par_spm_rd != 0 || par_aw != 0)
      fail($sformatf("24: %0d scratchpad reads, %0d AW of a held row", par_spm_rd, par_aw));
    // realigner job FIFOs (25): the job is never realigned
    par_case("25 load", PM_RALN_LD, 25, 1'(rep), 1'b1, 1'b0, ERR_FIFO_CTRL);
    if (par_spm_wr != 0) fail($sformatf("25 load: %0d scratchpad writes", par_spm_wr));
    par_case("25 store", PM_RALN_ST, 25, 1'(!rep), 1'b1, 1'b1, ERR_FIFO_CTRL);
    if (par_aw != 0 || par_w != 0)
      fail($sformatf("25 store: %0d AW, %0d W of a held job", par_aw, par_w));
    // store response FIFO (26), data only: either field value
    par_case("26", PM_SRSP, 26, 1'(rep), 1'b0, 1'b1, ERR_FIFO_DATA);
    if (!par_marked) fail("26: no scratchpad read");
  end
  // the paths were left empty: clean tasks on both ports together
  conc_split = 1'b1;
  allow_err  = 1'b0;
  repeat (2) conc_round(4, 4, max_row_cfg);
  disable fork;
endtask

task automatic t_parity_fatal();
  dma_task_t   tl;
  dma_task_t   ts;
  int unsigned t0;
  allow_err = 1'b1;
  fork
    cp_model();
  join_none
  // B tracker (27): the store still takes every B response and ends with CTRL_PAR
  par_case("27", PM_BTRK, 27, 1'b1, 1'b1, 1'b1, ERR_CTRL_PAR);
  if (!cp_fatal || abort !== 1'b1) fail("27: the fatal report did not hold the abort");
  if (wr_out != 0) fail($sformatf("27: %0d writes outstanding at the store's done", wr_out));
  if (idle !== 1'b1) fail("27: not idle after the store's done");
  bench_reset();
  conc_split = 1'b1;
  allow_err  = 1'b0;
  conc_round(2, 2, max_row_cfg);
  // W-order FIFO (28): a store's first AW takes the flipped parity while a long load runs
  allow_err       = 1'b1;
  csr.drain_limit = 32'd3000;
  par_mode        = PM_WORD;
  par_exp_ctrl    = 1'b1;
  par_port        = 1;
  par_arm(28, 1'b0);
  tl = long_task(1'b0);
  ts = par_task(1'b1);
  fork
    start_task(tl);
    start_task(ts);
  join
  t0 = cyc;
  while (par_reps == 0 && cyc - t0 < 20000) @(posedge clk);
  if (par_reps == 0) fail("28: no report");
  allow_hung = 1'b1;
  // responses are still taken: the load drains (its done pulses, nothing outstanding)
  wait_done(0);
  if (rd_out != 0) fail($sformatf("28: %0d reads outstanding at the load's done", rd_out));
  t0 = cyc;
  while (hung !== 1'b1 && cyc - t0 < 20000) @(posedge clk);
  repeat (200) @(posedge clk);
  if (hung !== 1'b1) fail("28: o_hung did not rise past DRAIN_LIMIT");
  if (!task_active[1]) fail("28: the store ended although its W beats cannot leave");
  if (idle === 1'b1) fail("28: o_idle with a granted burst's W beats held");
  if (par_w != 0 || par_w_after_rep != 0)
    fail($sformatf("28: %0d W beats (%0d after the report)", par_w, par_w_after_rep));
  if (par_reps != 1) fail($sformatf("28: %0d reports, expected 1", par_reps));
  if (par_inj_dones != 1) fail($sformatf("28: %0d o_inj_done pulses", par_inj_dones));
  $display("parity: 28: %0d report, %0d AW, %0d W, %0d R beats after the report, load done, store held",
           par_reps, par_aw, par_w, par_rbeats_after_rep);
  task_active[1] = 1'b0;  // the store is lost with the reset
  par_disarm();
  csr.drain_limit = 32'd100000;
  bench_reset();
  allow_err = 1'b0;
  conc_round(2, 2, max_row_cfg);
  disable fork;
endtask
