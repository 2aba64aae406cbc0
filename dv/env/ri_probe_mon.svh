// ri_probe_mon: records, every core cycle, the probes of ri_irq_if (internal nets of the
// block) so that race and alignment tests can check that the cycle relation they aim at
// really happened. Always logged: every error report (cycle, index, class, source,
// address, detail), flush pulses, rising and falling edges of the DMA abort, software-
// abort pulses, busy edges, completion records handed to the writer (cycle and tag).
// Each error report also carries the band sequencer's finished band loads and stores at
// that cycle: in a band-streaming command the failing load is band ld_band and the
// failing store band st_band (loads and stores each run one band at a time). Logged only
// while log_dense is set (they occur every cycle of a transfer): DMA scratchpad writes and
// scrubber grants with their word address, tile deliveries and MAC issue cycles. Counted
// always: cycles in which a post-processor read waits. Cycle numbers are the AXI
// monitor's (env.cycle()).
class ri_probe_mon;
  typedef virtual ri_irq_if vif_t;
  typedef virtual ri_axi_if #(.WB(WB)) axi_vif_t;

  typedef struct {
    longint          t;
    int              idx;   // ERRI_* index of the reporting unit
    int              cls;
    int              src;
    longint unsigned addr;
    bit [31:0]       info;
    int              ld_band;  // band loads finished (index of the load in progress)
    int              st_band;  // band stores finished (index of the store in progress)
  } err_s;

  typedef struct {
    longint t;
    int     tag;
  } rec_s;

  typedef struct {
    longint t;
    int     addr;
  } acc_s;

  vif_t     vif;
  axi_vif_t axi;
  longint   cyc;
  bit       log_dense;
  err_s     errs[$];
  longint   flush_t[$];
  longint   abort_rise_t[$];
  longint   abort_fall_t[$];
  longint   sw_abort_t[$];
  longint   busy_rise_t[$];
  longint   busy_fall_t[$];
  rec_s     recs[$];
  acc_s     dma_wr[$];
  acc_s     scrub[$];
  longint   tile_t[$];
  longint   mac_t[$];
  longint   n_vpp_rd_wait;
  bit       prev_abort;
  bit       prev_busy;

  function new(vif_t v, axi_vif_t a);
    vif = v;
    axi = a;
  endfunction

  function void clear();
    errs.delete();
    flush_t.delete();
    abort_rise_t.delete();
    abort_fall_t.delete();
    sw_abort_t.delete();
    busy_rise_t.delete();
    busy_fall_t.delete();
    recs.delete();
    dma_wr.delete();
    scrub.delete();
    tile_t.delete();
    mac_t.delete();
    n_vpp_rd_wait = 0;
  endfunction

  task run();
    forever begin
      @(posedge axi.clk);
      cyc++;
      if (axi.rst_n !== 1'b1) begin
        prev_abort = 0;
        prev_busy  = 0;
        continue;
      end
      for (int i = 0; i < 8; i++)
        if (vif.p_err_valid[i] === 1'b1)
          errs.push_back('{t: cyc, idx: i, cls: int'(vif.p_err_cls[i]),
                           src: int'(vif.p_err_src[i]), addr: vif.p_err_addr[i],
                           info: vif.p_err_info[i], ld_band: int'(vif.p_band_ld),
                           st_band: int'(vif.p_band_st)});
      if (vif.p_rec_take === 1'b1) recs.push_back('{t: cyc, tag: int'(vif.p_rec_tag)});
      if (vif.p_flush === 1'b1) flush_t.push_back(cyc);
      if (vif.p_sw_abort === 1'b1) sw_abort_t.push_back(cyc);
      if (vif.p_vpp_rd_wait === 1'b1) n_vpp_rd_wait++;
      if ((vif.p_dma_abort === 1'b1) != prev_abort) begin
        if (!prev_abort) abort_rise_t.push_back(cyc);
        else abort_fall_t.push_back(cyc);
        prev_abort = !prev_abort;
      end
      if ((vif.p_busy === 1'b1) != prev_busy) begin
        if (!prev_busy) busy_rise_t.push_back(cyc);
        else busy_fall_t.push_back(cyc);
        prev_busy = !prev_busy;
      end
      if (log_dense) begin
        if (vif.p_dma_wr_hs === 1'b1)
          dma_wr.push_back('{t: cyc, addr: int'(vif.p_dma_wr_addr)});
        if (vif.p_scrub_hs === 1'b1) scrub.push_back('{t: cyc, addr: int'(vif.p_scrub_addr)});
        if (vif.p_tile_hs === 1'b1) tile_t.push_back(cyc);
        if (vif.p_mac_valid === 1'b1) mac_t.push_back(cyc);
      end
    end
  endtask

  // Error reports of one class (any class when cls < 0) from cycle t0 on.
  function void find_errs(int cls, longint t0, ref err_s out[$]);
    out.delete();
    foreach (errs[i])
      if (errs[i].t >= t0 && (cls < 0 || errs[i].cls == cls)) out.push_back(errs[i]);
  endfunction

  // Cycle the record of the command with tag t was handed to the writer (first at or
  // after t0), or -1.
  function longint rec_time(int tag, longint t0 = 0);
    foreach (recs[i]) if (recs[i].tag == tag && recs[i].t >= t0) return recs[i].t;
    return -1;
  endfunction

  function int n_flush(longint t0, longint t1);
    int n = 0;
    foreach (flush_t[i]) if (flush_t[i] >= t0 && flush_t[i] <= t1) n++;
    return n;
  endfunction
endclass
