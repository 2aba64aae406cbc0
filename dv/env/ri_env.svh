// ri_env: the top-level environment. Builds the AXI memory agent and monitor, the APB
// agent, the interrupt monitor, the reference model, the scoreboard and the coverage
// collector around one shared external memory image and error map, and starts the
// per-cycle processes. The probe monitor records internal nets for the race tests and the
// error coverage collector samples error classes, sources, policies and races. Tests write
// external memory through put_ext() so the agent's memory and the model's copy stay
// identical until the block starts writing.
class ri_env;
  typedef virtual ri_axi_if #(.WB(WB)) axi_vif_t;
  typedef virtual ri_apb_if apb_vif_t;
  typedef virtual ri_irq_if irq_vif_t;

  axi_vif_t        axi_vif;
  apb_vif_t        apb_vif;
  irq_vif_t        irq_vif;
  ri_axi_cfg       acfg;
  ri_sparse_mem    mem;
  ri_err_map       errs;
  ri_axi_mem_agent axi;
  ri_axi_monitor   mon;
  ri_apb_agent     apb;
  ri_irq_monitor   irqm;
  ri_ref_model     model;
  ri_scoreboard    sb;
  ri_coverage      cov;
  ri_probe_mon     prb;
  ri_err_cov       ecov;

  function new(axi_vif_t a, apb_vif_t p, irq_vif_t i);
    axi_vif = a;
    apb_vif = p;
    irq_vif = i;
    acfg = new();
    mem = new();
    errs = new();
    axi = new(a, acfg, mem, errs);
    mon = new(a, CFG.AXI_MAX_RD, CFG.AXI_MAX_WR);
    apb = new(p);
    irqm = new(i, a);
    model = new(CFG, mem, errs);
    sb = new(model, mon, irqm);
    cov = new();
    prb = new(i, a);
    ecov = new();
  endfunction

  task start();
    fork
      axi.run();
      mon.run();
      irqm.run();
      prb.run();
    join_none
  endtask

  function void put_ext(longint unsigned a, byte unsigned b[]);
    mem.wr_bytes(a, b);
    model.ext.wr_bytes(a, b);
  endfunction

  function void put_ext_bits(longint unsigned a, bit [DESC_BITS-1:0] d);
    for (int i = 0; i < DESC_BYTES; i++) begin
      mem.wr(a + i, d[8*i +: 8]);
      model.ext.wr(a + i, d[8*i +: 8]);
    end
  endfunction

  function longint cycle();
    return mon.cyc;
  endfunction
endclass
