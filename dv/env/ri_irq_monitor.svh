// ri_irq_monitor: watches the three level interrupts every core cycle. Records the cycles
// of every rising and falling edge and flags an X on any of them after reset.
class ri_irq_monitor;
  typedef virtual ri_irq_if vif_t;
  typedef virtual ri_axi_if #(.WB(WB)) axi_vif_t;

  vif_t     vif;
  axi_vif_t axi;   // core clock and reset
  longint   cyc;
  bit       prev[3];
  longint   rise[3][$];
  longint   fall[3][$];
  string    names[3] = '{"irq_done", "irq_ce", "irq_fatal"};

  function new(vif_t v, axi_vif_t a);
    vif = v;
    axi = a;
  endfunction

  function void clear();
    foreach (rise[i]) rise[i].delete();
    foreach (fall[i]) fall[i].delete();
  endfunction

  function bit level(int i);
    return prev[i];
  endfunction

  task run();
    forever begin
      logic [2:0] v;
      @(posedge axi.clk);
      cyc++;
      v = {vif.irq_fatal, vif.irq_ce, vif.irq_done};
      if (axi.rst_n !== 1'b1) begin
        foreach (prev[i]) prev[i] = 0;
        continue;
      end
      for (int i = 0; i < 3; i++) begin
        if ($isunknown(v[i])) ri_log::error({names[i], " is X"});
        else begin
          if (v[i] && !prev[i]) rise[i].push_back(cyc);
          if (!v[i] && prev[i]) fall[i].push_back(cyc);
          prev[i] = v[i];
        end
      end
    end
  endtask
endclass
