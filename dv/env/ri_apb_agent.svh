// ri_apb_agent: APB4 manager on the APB clock. write()/read() run one transfer each
// (setup phase, access phase, wait for PREADY) and return PSLVERR; a limit on wait states
// turns a hung access into an error instead of a hang. Accesses are serialized by a
// semaphore so concurrent test threads cannot interleave phases.
// The manager is reset with the subordinate: when PRESETn falls during a transfer (or is
// low when one would start) the transfer is abandoned at once, PSEL and PENABLE drop and
// the bus returns to idle; the call then returns without PSLVERR, with read data zero and
// last_abandoned set (wr() and rd() report it as an error).
class ri_apb_agent;
  typedef virtual ri_apb_if vif_t;

  vif_t     vif;
  semaphore lock;
  int       max_wait = 2000;
  int       n_slverr;
  int       n_abandoned;     // transfers cut by an APB reset
  bit       last_abandoned;  // the last transfer was cut by an APB reset
  bit       trace;   // +APB_TRACE prints every access

  function new(vif_t v);
    vif = v;
    lock = new(1);
    trace = $test$plusargs("APB_TRACE");
  endfunction

  task idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endtask

  // Next APB clock edge, or the fall of PRESETn before it; returns 1 when in reset.
  task edge_or_reset(output bit in_reset);
    if (vif.presetn === 1'b1) @(posedge vif.pclk or negedge vif.presetn);
    in_reset = (vif.presetn !== 1'b1);
  endtask

  task xfer(bit wr, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
            output bit slverr);
    int n = 0;
    bit cut;
    lock.get();
    last_abandoned = 1'b0;
    edge_or_reset(cut);
    if (!cut) begin
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= wr;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      vif.pstrb <= wr ? 4'hF : 4'h0;
      vif.pprot <= 3'b000;
      edge_or_reset(cut);
    end
    if (!cut) begin
      vif.penable <= 1'b1;
      forever begin
        edge_or_reset(cut);
        if (cut || vif.pready === 1'b1) break;
        if (++n > max_wait) begin
          ri_log::error($sformatf("APB %s %03h: no PREADY after %0d cycles",
                                  wr ? "write" : "read", addr, max_wait));
          break;
        end
      end
    end
    if (cut) begin
      // reset with the subordinate: the manager's outputs return to idle at once
      idle();
      rdata = '0;
      slverr = 1'b0;
      last_abandoned = 1'b1;
      n_abandoned++;
      if (trace) ri_log::info($sformatf("APB %s %03h abandoned at an APB reset",
                                        wr ? "write" : "read ", addr));
    end else begin
      rdata = vif.prdata;
      slverr = (vif.pslverr === 1'b1);
      if (slverr) n_slverr++;
      if (trace) ri_log::info($sformatf("APB %s %03h %08h%s", wr ? "write" : "read ", addr,
                                        wr ? wdata : rdata, slverr ? " PSLVERR" : ""));
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    end
    lock.put();
  endtask

  task write(bit [11:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0] d;
    xfer(1'b1, addr, data, d, slverr);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    xfer(1'b0, addr, 32'h0, data, slverr);
  endtask

  // Write that must succeed.
  task wr(bit [11:0] addr, bit [31:0] data);
    bit e;
    write(addr, data, e);
    if (e) ri_log::error($sformatf("APB write %03h = %08h: PSLVERR", addr, data));
    if (last_abandoned) ri_log::error($sformatf("APB write %03h: cut by an APB reset", addr));
  endtask

  // Read that must succeed.
  task rd(bit [11:0] addr, output bit [31:0] data);
    bit e;
    read(addr, data, e);
    if (e) ri_log::error($sformatf("APB read %03h: PSLVERR", addr));
    if (last_abandoned) ri_log::error($sformatf("APB read %03h: cut by an APB reset", addr));
  endtask
endclass
