// ri_test_err_fifo: parity errors injected into internal FIFOs (INJ target 4, FIFO ID in
// INJ_MASK[3:0], field in INJ_MASK[4]: 0 data, 1 control), +FIELD=ctrl|data. For every
// FIFO ID 0..15 a single shot is armed and three independent commands run: a compute
// command (operands loaded beforehand, outputs not read), a store and a load. The
// expected outcome of each ID comes from the errors chapter (Internal FIFO parity, its
// table and the paragraphs after it), never from the block:
//   IDs 0-2   command processor job queues, one control field that takes either value of
//             INJ_MASK[4]: FIFO_CTRL from CP, the compute command aborts.
//   IDs 4-8   decoder, window, scheduler (written by the compute command only): data
//             FIFO_DATA, control FIFO_CTRL, from WSD, AWIN or BSCH; the compute aborts.
//   ID 11     post-processor read-response storage, data field only: FIFO_DATA (compute);
//             with the control field the injection selects no field.
//   ID 12     post-processor pending output words: both fields (compute).
//   ID 13, 14 DMA load path (the load aborts), store W buffer (the store aborts); the
//             report carries info[3:0] = ID, info[8] = 1 for the control field.
//   ID 15     DMA descriptor-fetch return buffer, first beat of the next descriptor
//             fetched (the compute's): data FIFO_DATA from DMA, logged only, and the
//             descriptor is rejected (ABORTED, tag 0, class RPOISON, err_addr the
//             descriptor address); control CTRL_PAR from DMA, fatal: STATUS.FATAL,
//             IRQ_STATUS.FATAL, o_irq_fatal, no record from that descriptor on. ID 15 is
//             the last one, so the fatal error ends the run.
//   IDs 3, 10 no FIFO; ID 9 (accumulator error-report queue) has no data field and is
//             written only when an uncorrectable accumulator word is reported, which no
//             command of this test causes: the injection takes no effect, INJ_CTRL.ARM
//             stays set, every record is as the model predicts and the error log stays
//             empty; the test then clears ARM.
// With +FIELD=data ERR_POLICY.FIFO_DATA is set, so a FIFO_DATA report aborts the command
// that wrote the FIFO (without it the poisoned data would make the outputs
// unpredictable). For every ID the test checks the shot (applied or still armed), each
// of the three records (the aborted one: status, class, err_info and err_addr of the
// report; the others as the model predicts) and the first-error capture (valid, class,
// source, address 0, the detail the chapter defines).
class ri_test_err_fifo extends ri_test_err_base;
  // which command an applied shot affects
  localparam int W_NONE = -1;  // no effect
  localparam int W_CMP = 0;  // the compute command aborts
  localparam int W_STORE = 1;  // the store aborts
  localparam int W_LOAD = 2;  // the load aborts
  localparam int W_DESC = 3;  // the compute's descriptor is rejected
  localparam int W_FATAL = 4;  // fatal error, no further record

  typedef struct {
    int        which;     // W_*
    int        cls;       // class of the report
    int        src;       // source of the report
    bit [31:0] info_mask; // detail bits the chapter defines
    bit [31:0] info;
  } exp_s;

  string field = "ctrl";

  function new(ri_env e, string n);
    super.new(e, n);
    void'($value$plusargs("FIELD=%s", field));
  endfunction

  // The errors chapter's outcome of a single shot on FIFO id (ctrl: control field).
  static function exp_s expect_of(int id, bit ctrl);
    exp_s e;
    int   fc = ctrl ? ERR_FIFO_CTRL : ERR_FIFO_DATA;
    e.which = W_CMP;
    e.cls = fc;
    e.info_mask = 32'hFFFF_FFFF;
    e.info = 0;
    case (id)
      0, 1, 2: begin
        e.cls = ERR_FIFO_CTRL;  // control field only, either value of INJ_MASK[4]
        e.src = SRC_CP;
      end
      4, 5: e.src = SRC_WSD;
      6, 7: e.src = SRC_AWIN;
      8: begin
        e.src = SRC_BSCH;
        e.info_mask = 0;  // the group's entry
      end
      11: begin
        e.src = SRC_VPP;
        if (ctrl) e.which = W_NONE;  // data field only
      end
      12: e.src = SRC_VPP;
      13, 14, 15: begin
        e.src = SRC_DMA;
        e.which = (id == 13) ? W_LOAD : (id == 14) ? W_STORE : ctrl ? W_FATAL : W_DESC;
        if (id == 15 && ctrl) e.cls = ERR_CTRL_PAR;
        e.info_mask = 32'h1FF;
        e.info = 32'(id) | (32'(ctrl) << 8);
      end
      default: e.which = W_NONE;  // 3 and 10: no FIFO; 9: see the header
    endcase
    if (e.which == W_NONE) e.cls = ERR_NONE;
    return e;
  endfunction

  static function string wname(int w);
    case (w)
      W_CMP:   return "compute aborts";
      W_STORE: return "store aborts";
      W_LOAD:  return "load aborts";
      W_DESC:  return "descriptor rejected";
      W_FATAL: return "fatal";
      default: return "no effect";
    endcase
  endfunction

  // Fatal error (ID 15 control field): the block stops issuing; records from ring index
  // idx on are never written.
  task check_fatal(string what, int idx, int ra, int rb, int nb);
    bit [31:0] v;
    for (int i = 0; i < 400; i++) begin
      rd(REG_STATUS, v);
      if (v[2]) break;
      repeat (40) @(posedge env.apb_vif.pclk);
    end
    if (!v[2]) ri_log::error($sformatf("%s: STATUS %08h, FATAL never set", what, v));
    rd(REG_IRQ_STATUS, v);
    if (!v[IRQ_FATAL]) ri_log::error($sformatf("%s: IRQ_STATUS %08h without FATAL", what, v));
    repeat (10) @(posedge env.axi_vif.clk);
    if (!env.irqm.level(2)) ri_log::error({what, ": o_irq_fatal not high"});
    repeat (2000) @(posedge env.axi_vif.clk);
    rd(REG_RING_CONS, v);
    if (v[15:0] != 16'(idx))
      ri_log::error($sformatf("%s: RING_CONS %0d after the fatal error, expected %0d", what,
                              v[15:0], idx));
    no_records_from(idx);
    spm_undef(rb, nb);
    env.sb.expect_fatal = 1;
  endtask

  virtual task body();
    ri_layer l;
    bit [DESC_BITS-1:0] cmp;
    int ra;
    int rb;
    int nb = (WBY == 32) ? 2048 : 512;
    bit ctrl = (field == "ctrl");
    bit [31:0] v;
    if (field != "ctrl" && field != "data") ri_log::error({"unknown +FIELD=", field});
    l = (WBY == 32) ? conv1x1(4, 4, 64, 16) : conv1x1(2, 2, 16, 8);
    l = queue_layer_x(l, ri_gen_wmat::SP_RAND50, 0);
    cmp = pending.pop_back();
    void'(pending_irq.pop_back());
    ra = spm_region(nb);
    rb = spm_alloc(nb);
    submit();
    wait_done();
    if (!ctrl) set_policy(1 << POL_FIFO_DATA);
    env.apb.wr(REG_IRQ_ENABLE, 32'((1 << IRQ_DONE) | (1 << IRQ_FATAL)));
    for (int id = 0; id < 16; id++) begin
      int     idx;
      int     nab = 0;
      exp_s   e = expect_of(id, ctrl);
      string  what = $sformatf("FIFO %0d %s (%s)", id, field, wname(e.which));
      longint da;
      ri_layer c = new();
      c.from_bits(cmp);
      c.tag = tag_next++;
      clear_first();
      arm(INJ_TGT_FIFO, 73'(id) | (73'(ctrl) << 4));
      idx = next_idx();
      da = ring_base + 64 * (idx & ((1 << ring_log2) - 1));
      add(c.to_bits());
      void'(store_from(ra, nb));
      void'(load_to(rb, nb));
      submit();
      ri_log::info({what, ": expected"});
      if (e.which == W_FATAL) begin
        check_fatal(what, idx, ra, rb, nb);
        check_applied(what);
        check_first(what, e.cls, e.src, 1, 0, e.info_mask, e.info);
        break;
      end
      wait_done();
      // the shot: applied (ARM cleared by the block) or, selecting no field, still armed
      rd(REG_INJ_CTRL, v);
      if (e.which == W_NONE) begin
        if (!v[INJ_ARM])
          ri_log::error($sformatf("%s: INJ_CTRL %08h, the shot was applied", what, v));
        env.apb.wr(REG_INJ_CTRL, 32'(INJ_TGT_FIFO));
        repeat (20) @(posedge env.axi_vif.clk);
      end else if (v[INJ_ARM]) begin
        ri_log::error($sformatf("%s: INJ_CTRL %08h still armed", what, v));
      end
      // the expected records
      case (e.which)
        W_CMP, W_STORE, W_LOAD: begin
          int k = rec_k(idx + e.which);
          set_rec(k, CPL_ABORTED, e.cls, e.info_mask != 0, e.info, 0);
          if (e.which == W_STORE) outputs_maybe(env.model.exp_cpl[k].cmd);
          if (e.which == W_LOAD) spm_undef(rb, nb);
        end
        W_DESC: begin
          int k = rec_k(idx);
          ri_exp_cpl_s x = env.model.exp_cpl[k];
          x.rec.tag = 0;
          x.rec.nz_macs_hi = 0;
          x.rec.nz_macs_lo = 0;
          if (x.irq_en) env.model.n_irq_done--;
          x.irq_en = 0;
          env.model.exp_cpl[k] = x;
          set_rec(k, CPL_ABORTED, ERR_RPOISON, 1, 0, da, 0);
        end
        default: ;
      endcase
      for (int j = 0; j < 3; j++) begin
        int k = rec_k(idx + j);
        cpl_rec_t r;
        if (written_rec(env.model.exp_cpl[k].cmd, r) && r.status == CPL_ABORTED) nab++;
        if (j == 0 && e.which == W_DESC)
          check_rec(what, idx, CPL_ABORTED, ERR_RPOISON, 1, da, 32'hFFFF_FFFF, 0);
        else if (j == e.which)
          check_rec(what, idx + j, CPL_ABORTED, e.cls, 1, 0, e.info_mask, e.info);
        else
          check_rec(what, idx + j, int'(env.model.exp_cpl[k].rec.status),
                    int'(env.model.exp_cpl[k].rec.err_class));
      end
      ri_log::info($sformatf("%s: %0d of 3 records aborted", what, nab));
      if (e.which == W_NONE) begin
        rd(REG_ERR_FIRST0, v);
        if (v[0])
          ri_log::error($sformatf("%s: ERR_FIRST0 %08h, expected no error report", what, v));
      end else begin
        check_first(what, e.cls, e.src, 1, 0, e.info_mask, e.info);
        if (e.which == W_DESC) begin
          rd(REG_ERR_FIRST0, v);
          if (!v[1])
            ri_log::error($sformatf("%s: ERR_FIRST0 %08h without MULTI (the rejection's %s",
                                    what, v, "RPOISON report)"));
        end
      end
      spm_undef(l.out_base, l.out_h * l.out_row_pitch);
    end
  endtask
endclass
