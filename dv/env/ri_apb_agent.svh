// ri_apb_agent: APB4 manager on the APB clock. write()/read() run one transfer each
// (setup phase, access phase, wait for PREADY) and return PSLVERR; a limit on wait states
// turns a hung access into an error instead of a hang. Accesses are serialized by a
// semaphore so concurrent test threads cannot interleave phases.
class ri_apb_agent;
  typedef virtual ri_apb_if vif_t;

  vif_t     vif;
  semaphore lock;
  int       max_wait = 2000;
  int       n_slverr;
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

  task xfer(bit wr, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
            output bit slverr);
    int n = 0;
    lock.get();
    @(posedge vif.pclk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= wr;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= wr ? 4'hF : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.pclk);
    vif.penable <= 1'b1;
    forever begin
      @(posedge vif.pclk);
      if (vif.pready === 1'b1) break;
      if (++n > max_wait) begin
        ri_log::error($sformatf("APB %s %03h: no PREADY after %0d cycles", wr ? "write" : "read",
                                addr, max_wait));
        break;
      end
    end
    rdata = vif.prdata;
    slverr = (vif.pslverr === 1'b1);
    if (slverr) n_slverr++;
    if (trace) ri_log::info($sformatf("APB %s %03h %08h%s", wr ? "write" : "read ", addr,
                                      wr ? wdata : rdata, slverr ? " PSLVERR" : ""));
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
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
  endtask

  // Read that must succeed.
  task rd(bit [11:0] addr, output bit [31:0] data);
    bit e;
    read(addr, data, e);
    if (e) ri_log::error($sformatf("APB read %03h: PSLVERR", addr));
  endtask
endclass
