// ri_bus_faults: the model's view of the bus faults a test sets up in the fault map
// (ri_err_map: address ranges and burst rules) and of the registers that decide their
// outcome (ERR_POLICY, WDOG_RD, WDOG_WR, DRAIN_LIMIT; register chapter). Bursts are cut
// as the DMA engine chapter (Row walk and burst splitting) cuts them: every burst starts
// on a beat boundary and has min(16, beats left, beats to the next 4 KiB boundary)
// beats. Burst rules are matched as the agent matches them (ri_err_map::match), with the
// model's own count of matching bursts per rule, so a rule set up before a doorbell
// selects the same burst in the model as on the bus as long as only the model's commands
// issue bursts in the rule's address range. The load path gives the bursts of each load
// task to LOAD0 and LOAD1 alternately, starting with LOAD0 (DMA engine chapter, Load
// path), so the caller names the burst's own ID and a rule naming one load ID selects the
// same bursts as on the bus (the bursts of one ID are issued in order). A rule with nth
// that names no ID counts the bursts of both load IDs in the order the model cuts them,
// while the agent counts them in AR order, which may differ when the AR channel
// backpressures with both load channels waiting: such a rule is safe only while its
// range holds one burst per task or the AR channel is not backpressured.
class ri_bus_faults;
  typedef struct {
    longint unsigned addr;  // start address (beat aligned)
    int              len;   // beats - 1
  } burst_s;

  // Outcome of a withheld response (hold_outcome).
  localparam int HOLD_NONE = 0;  // the response comes before the watchdog limit
  localparam int HOLD_TIMEOUT = 1;  // TIMEOUT, the response comes later
  localparam int HOLD_HUNG = 2;  // TIMEOUT, then no response within DRAIN_LIMIT (HUNG)

  ri_err_map errs;
  int        nby;
  // registers (reset values of the register chapter)
  int        policy = 0;
  longint    wdog_rd = 4096;
  longint    wdog_wr = 4096;
  longint    drain = 65536;
  // Longest response latency of a bus profile, with backpressure: a hold that ends
  // within this margin of a limit cannot be predicted either way.
  longint    max_lat = 600;
  int        mseen[int];

  function new(ri_err_map e, int bytes_per_beat);
    errs = e;
    nby = bytes_per_beat;
  endfunction

  function bit pol(int cls);
    case (cls)
      ERR_RD_BUS:    return policy[0];
      ERR_RPOISON:   return policy[1];
      ERR_SPM_UE:    return policy[2];
      ERR_ACC_UE:    return policy[3];
      ERR_FIFO_DATA: return policy[4];
      default:       return 0;
    endcase
  endfunction

  // The bursts of n bytes from external address e0.
  function void split(longint unsigned e0, longint n, ref burst_s b[$]);
    longint unsigned a = e0 & ~longint'(nby - 1);
    longint beats = ((e0 % nby) + n + nby - 1) / nby;
    b.delete();
    while (beats > 0) begin
      longint to4k = (4096 - (a % 4096)) / nby;
      longint k = (beats < 16) ? beats : 16;
      if (to4k < k) k = to4k;
      b.push_back('{addr: a, len: int'(k - 1)});
      a = (a + k * nby) & 40'hFF_FFFF_FFFF;
      beats -= k;
    end
  endfunction

  // The rule that applies to a burst of AXI ID id starting at a, or -1.
  function int match(bit wr, int id, longint unsigned a);
    if (errs.rules.size() == 0) mseen.delete();
    foreach (errs.rules[i]) begin
      if (errs.rules[i].wr != wr) continue;
      if (a < errs.rules[i].lo || a > errs.rules[i].hi) continue;
      if (errs.rules[i].id >= 0 && errs.rules[i].id != id) continue;
      if (!mseen.exists(i)) mseen[i] = 0;
      mseen[i]++;
      if (errs.rules[i].nth >= 0 && mseen[i] - 1 != errs.rules[i].nth) continue;
      return i;
    end
    return -1;
  endfunction

  // Response of read beat b of a burst (rule r or -1) at beat address ba: the rule's
  // response on a chosen beat, else the address ranges'.
  function bit [1:0] rd_resp(int r, int b, int len, longint unsigned ba);
    if (errs.beat_sel(r, b, len) && errs.rules[r].resp != 0) return errs.rules[r].resp;
    return errs.rd_resp(ba, nby);
  endfunction

  // RPOISON of the 64-bit lane holding byte a of read beat b.
  function bit rd_pois(int r, int b, int len, longint unsigned ba, longint unsigned a);
    if (errs.beat_sel(r, b, len) && errs.rules[r].pois[(a - ba) / 8]) return 1;
    return errs.rd_poison(a);
  endfunction

  // B response of a write burst of nbytes bytes at a (rule r or -1).
  function bit [1:0] wr_resp(int r, longint unsigned a, longint nbytes);
    if (r >= 0 && errs.rules[r].resp != 0) return errs.rules[r].resp;
    return errs.wr_resp(a, int'(nbytes));
  endfunction

  // What a rule's hold does to the burst (read or write limit): HOLD_NONE, HOLD_TIMEOUT
  // or HOLD_HUNG. The hold adds to the bus latency; a hold within max_lat of the
  // watchdog limit or of the limit plus DRAIN_LIMIT is a stimulus error.
  function int hold_outcome(int r, bit wr);
    longint lim = wr ? wdog_wr : wdog_rd;
    longint h;
    if (r < 0 || errs.rules[r].hold == 0 || lim == 0) return HOLD_NONE;
    h = errs.rules[r].hold;
    if (h == ri_err_map::HOLD_FOREVER) return (drain != 0) ? HOLD_HUNG : HOLD_TIMEOUT;
    if (h + max_lat < lim) return HOLD_NONE;
    if (h < lim) begin
      ri_log::error($sformatf("stimulus error: hold %0d within %0d cycles of the limit %0d",
                              h, max_lat, lim));
      return HOLD_NONE;
    end
    if (drain == 0 || h + max_lat < lim + drain) return HOLD_TIMEOUT;
    if (h < lim + drain + max_lat)
      ri_log::error($sformatf("stimulus error: hold %0d within %0d cycles of %0d + %0d", h,
                              max_lat, lim, drain));
    return HOLD_HUNG;
  endfunction
endclass
