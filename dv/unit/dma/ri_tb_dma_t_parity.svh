// ri_tb_dma_t_parity: tests parity and parity_fatal, written from the DMA chapter (FIFO
// parity, Task interface) and the errors chapter (Internal FIFO parity). Each case arms a
// single-shot INJ_FIFO injection (inj_mask[5:0] the ID, inj_mask[6] the field) with no
// traffic in flight, starts a task (or a client request) whose first write into the named
// storage takes the flipped parity, and checks: exactly one report (source DMA, address
// 0, info = {control, 2'b0, ID[5:0]}, class FIFO_DATA, FIFO_CTRL or, for IDs 27, 28 and
// 31 to 33, CTRL_PAR), one o_inj_done pulse, the task's result class, and the outcome the
// chapter gives the failing entry.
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
//                 DRAIN_LIMIT); a clean completion record write (B OKAY) through the
//                 bench's client; 31 on the fetch AR FIFO (no AR leaves, the FIFO keeps
//                 room for one more request), on the record AW FIFO (no AW leaves) and on
//                 the record W FIFO (AW already out: no W beat leaves); 32 with both
//                 field values (the record's B reaches the client once, as SLVERR, the
//                 report follows its handshake); 33 on a load and on a store (the first
//                 AR / AW grant's issue time: the task drains and ends ERR_NONE, no
//                 TIMEOUT); each followed by a reset and a clean round
// ID 23 (descriptor-fetch buffer) needs fetch read data, which this bench does not return.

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
  PM_WORD,
  PM_CREQ,
  PM_CPLB,
  PM_WDOG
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

// the command processor's clients, driven by the bench in parity_fatal (IDs 31, 32)
typedef struct {
  logic [WB-1:0]  data;
  logic [NBY-1:0] strb;
  logic           last;
} cli_beat_t;
bit                cli_on;  // completion record writes may appear on the bus
logic [AXI_AW-1:0] cli_aw_exp[$];  // record AW addresses pushed, not yet on the bus
cli_beat_t         cli_w_exp[$];  // record beats pushed, not yet on the bus
int unsigned       cli_n_aw;  // record AW, W and B handshakes on the bus; client Bs
int unsigned       cli_n_w;
int unsigned       cli_n_b;
logic [1:0]        cli_b_resp;  // response of the last B the client took
int unsigned       cli_b_cyc;
localparam int unsigned CLI_BEATS = CPL_BYTES / NBY;

// ---------------------------------------------------------------- bench hooks
task automatic par_report();
  logic [31:0] info_exp;
  logic [ 3:0] cls_exp;
  par_reps++;
  par_rep_cyc = cyc;
  info_exp    = {23'd0, par_exp_ctrl, 2'd0, 6'(par_exp_id)};
  cls_exp     = !par_exp_ctrl ? ERR_FIFO_DATA :
                (par_exp_id inside {23, 27, 28, 31, 32, 33}) ? ERR_CTRL_PAR : ERR_FIFO_CTRL;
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

// a completion AW on the bus: the next one the client pushed, of a whole record
task automatic cli_aw_on_bus(input logic [AXI_AW-1:0] a, input logic [AXI_LENW-1:0] len);
  cli_n_aw++;
  if (cli_aw_exp.size() == 0) begin
    fail($sformatf("completion AW %h that the client did not push (or a held one)", a));
    return;
  end
  if (a != cli_aw_exp[0]) fail($sformatf("completion AW %h, client pushed %h", a, cli_aw_exp[0]));
  if (int'(len) != CLI_BEATS - 1) fail($sformatf("completion AWLEN %0d", len));
  void'(cli_aw_exp.pop_front());
endtask

// a completion W beat on the bus: the next one the client pushed, never poisoned
task automatic cli_w_on_bus();
  cli_n_w++;
  if (cli_w_exp.size() == 0) begin
    fail("completion W beat that the client did not push (or a held one)");
    return;
  end
  if (wdata !== cli_w_exp[0].data || wstrb !== cli_w_exp[0].strb || wlast !== cli_w_exp[0].last)
    fail("completion W beat differs from the client's");
  if (wpoison != '0) fail($sformatf("completion W beat with WPOISON %b", wpoison));
  void'(cli_w_exp.pop_front());
endtask

// a completion response handed to the client (i_cpl_b_ready is high)
task automatic cli_b();
  cli_n_b++;
  cli_b_resp = cpl_b_resp;
  cli_b_cyc  = cyc;
  if (!cli_on) fail("completion write response without a client request");
endtask

task automatic cli_fetch(input logic [AXI_AW-1:0] a, input int unsigned len);
  @(negedge clk);
  fetch_ar_valid = 1'b1;
  fetch_ar_addr  = a;
  fetch_ar_len   = AXI_LENW'(len);
  #1;
  while (fetch_ar_ready !== 1'b1) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
  fetch_ar_valid = 1'b0;
endtask

task automatic cli_aw(input logic [AXI_AW-1:0] a);
  cli_aw_exp.push_back(a);
  @(negedge clk);
  cpl_aw_valid = 1'b1;
  cpl_aw_addr  = a;
  cpl_aw_len   = AXI_LENW'(CLI_BEATS - 1);
  #1;
  while (cpl_aw_ready !== 1'b1) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
  cpl_aw_valid = 1'b0;
endtask

// W beats k0 .. k1 - 1 of a record
task automatic cli_w(input int unsigned k0, input int unsigned k1);
  for (int unsigned k = k0; k < k1; k++) begin
    cli_beat_t bt;
    for (int i = 0; i < WB / 32; i++) bt.data[i*32+:32] = $urandom();
    bt.strb = '1;
    bt.last = (k == CLI_BEATS - 1);
    cli_w_exp.push_back(bt);
    @(negedge clk);
    cpl_w_valid = 1'b1;
    cpl_w_data  = bt.data;
    cpl_w_strb  = bt.strb;
    cpl_w_last  = bt.last;
    #1;
    while (cpl_w_ready !== 1'b1) begin
      @(negedge clk);
      #1;
    end
  end
  @(negedge clk);
  cpl_w_valid = 1'b0;
endtask

task automatic wait_cycles_until_rep(input int unsigned n);
  int unsigned t0;
  t0 = cyc;
  while (par_reps == 0 && cyc - t0 < n) @(posedge clk);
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
  csr.inj_mask[FIFO_ID_W-1:0] = FIFO_ID_W'(id);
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
  fetch_ar_valid = 1'b0;
  cpl_aw_valid = 1'b0;
  cpl_w_valid = 1'b0;
  cli_on = 1'b0;
  cli_aw_exp.delete();
  cli_w_exp.delete();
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
  par_fatal_clients();
  par_fatal_wdog();
  disable fork;
endtask

// A fatal case of the clients' storage: arm, then reset once the report has been seen.
task automatic par_cli_end(input string name);
  if (par_reps != 1) fail($sformatf("%s: %0d parity reports, expected 1", name, par_reps));
  if (par_inj_dones != 1) fail($sformatf("%s: %0d o_inj_done pulses", name, par_inj_dones));
  if (par_reps != 0 && !cp_fatal) fail($sformatf("%s: the report was not CTRL_PAR", name));
  $display("parity: %s: %0d report, %0d AR, %0d record AW, %0d record W, %0d record B (resp %0d)",
           name, par_reps, n_ar, cli_n_aw, cli_n_w, cli_n_b, cli_b_resp);
  par_disarm();
  bench_reset();
endtask

// IDs 31 (client request FIFOs) and 32 (completion B buffer)
task automatic par_fatal_clients();
  logic [AXI_AW-1:0] ra;
  int unsigned       n_ar0;
  int unsigned       t0;
  allow_err = 1'b1;
  // a clean record write through the bench's client: one AW, its beats, B OKAY
  par_reps = 0;
  cli_on   = 1'b1;
  cli_n_aw = 0;
  cli_n_w  = 0;
  cli_n_b  = 0;
  ra       = 40'h14_0000_0000 + AXI_AW'(CPL_BYTES * $urandom_range(0, 127));
  fork
    cli_aw(ra);
    cli_w(0, CLI_BEATS);
  join
  t0 = cyc;
  while (cli_n_b == 0 && cyc - t0 < 2000) @(posedge clk);
  repeat (10) @(posedge clk);
  if (cli_n_aw != 1 || cli_n_w != CLI_BEATS || cli_n_b != 1 || cli_b_resp != AXI_RESP_OKAY)
    fail($sformatf("clean record: %0d AW, %0d W, %0d B, resp %0d", cli_n_aw, cli_n_w, cli_n_b,
                   cli_b_resp));
  if (par_reps != 0) fail("clean record: a parity report");
  // 31, fetch AR FIFO: the failing request never reaches AR
  par_mode = PM_CREQ;
  par_exp_ctrl = 1'b1;
  par_port = 0;
  cli_n_aw = 0;
  cli_n_w = 0;
  cli_n_b = 0;
  n_ar0 = n_ar;
  par_arm(31, 1'b0);
  cli_fetch(40'h15_0000_0000 + AXI_AW'(64 * $urandom_range(0, 63)), 64 / NBY - 1);
  wait_cycles_until_rep(200);
  repeat (200) @(posedge clk);
  if (n_ar != n_ar0)
    fail($sformatf("31 fetch: %0d AR after a failing fetch request", n_ar - n_ar0));
  if (fetch_ar_ready !== 1'b1) fail("31 fetch: the 2-entry FIFO has no room beside the held entry");
  par_cli_end("31 fetch AR");
  // 31, record AW FIFO: the failing request never reaches AW
  par_mode = PM_CREQ;
  cli_on   = 1'b1;
  cli_n_aw = 0;
  cli_n_w  = 0;
  cli_n_b  = 0;
  par_arm(31, 1'b1);
  cli_aw(40'h14_0000_0000 + AXI_AW'(CPL_BYTES * $urandom_range(0, 127)));
  wait_cycles_until_rep(200);
  repeat (200) @(posedge clk);
  if (cli_n_aw != 0) fail($sformatf("31 record AW: %0d AW left", cli_n_aw));
  cli_aw_exp.delete();
  par_cli_end("31 record AW");
  // 31, record W FIFO: the AW is out before the arm, its first beat fails: no W leaves
  par_mode = PM_CREQ;
  cli_on   = 1'b1;
  cli_n_aw = 0;
  cli_n_w  = 0;
  cli_n_b  = 0;
  cli_aw(40'h14_0000_0000 + AXI_AW'(CPL_BYTES * $urandom_range(0, 127)));
  t0 = cyc;
  while (cli_n_aw == 0 && cyc - t0 < 200) @(posedge clk);
  if (cli_n_aw != 1) fail("31 record W: the record's AW did not leave");
  par_arm(31, 1'b0);
  cli_w(0, 1);
  wait_cycles_until_rep(200);
  repeat (200) @(posedge clk);
  if (cli_n_w != 0) fail($sformatf("31 record W: %0d W beats left", cli_n_w));
  if (wvalid === 1'b1) fail("31 record W: WVALID with the record's beat held");
  par_cli_end("31 record W");
  // 32, both field values: the record is written, its B reaches the client as SLVERR
  for (int f = 0; f < 2; f++) begin
    string nm;
    nm       = $sformatf("32 field %0d", f);
    par_mode = PM_CPLB;
    cli_on   = 1'b1;
    cli_n_aw = 0;
    cli_n_w  = 0;
    cli_n_b  = 0;
    par_arm(32, 1'(f));
    fork
      cli_aw(40'h14_0000_0000 + AXI_AW'(CPL_BYTES * $urandom_range(0, 127)));
      cli_w(0, CLI_BEATS);
    join
    t0 = cyc;
    while ((cli_n_b == 0 || par_reps == 0) && cyc - t0 < 2000) @(posedge clk);
    repeat (50) @(posedge clk);
    if (cli_n_aw != 1 || cli_n_w != CLI_BEATS)
      fail($sformatf("%s: %0d AW, %0d W of the record", nm, cli_n_aw, cli_n_w));
    if (cli_n_b != 1) fail($sformatf("%s: %0d responses to the client", nm, cli_n_b));
    if (cli_b_resp != AXI_RESP_SLVERR)
      fail($sformatf("%s: the failing response reached the client as %0d", nm, cli_b_resp));
    if (par_reps != 0 && par_rep_cyc <= cli_b_cyc)
      fail($sformatf("%s: report at cycle %0d, the client took the B at %0d", nm, par_rep_cyc,
                     cli_b_cyc));
    par_cli_end(nm);
  end
  allow_err = 1'b0;
  conc_round(2, 2, max_row_cfg);
endtask

// ID 33 (watchdog issue-time FIFOs): the first AR (load) or AW (store) grant's issue time
// fails; the task drains under the fatal abort and ends with no error of its own
task automatic par_fatal_wdog();
  for (int p = 0; p < 2; p++) begin
    string nm;
    int unsigned to0;
    nm  = (p == 0) ? "33 load" : "33 store";
    to0 = n_to_evt[p];
    allow_err = 1'b1;
    par_case(nm, PM_WDOG, 33, 1'(p), 1'b1, 1'(p), ERR_NONE);
    if (!cp_fatal || abort !== 1'b1)
      fail($sformatf("%s: the fatal report did not hold the abort", nm));
    if (n_to_evt[p] != to0) fail($sformatf("%s: %0d TIMEOUT reports", nm, n_to_evt[p] - to0));
    if (rd_out != 0 || wr_out != 0)
      fail($sformatf("%s: %0d reads, %0d writes outstanding at the done", nm, rd_out, wr_out));
    if (idle !== 1'b1) fail($sformatf("%s: not idle after the done", nm));
    bench_reset();
    allow_err = 1'b0;
    conc_round(2, 2, max_row_cfg);
  end
endtask
