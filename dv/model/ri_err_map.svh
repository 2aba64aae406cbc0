// ri_err_map: the faults the AXI memory agent applies, shared by the agent (which applies
// them) and the reference model and tests (which predict their effect).
// * Address ranges: a read beat overlapping a range answers SLVERR/DECERR; RPOISON is set
//   on each 64-bit lane overlapping a poison range; a write burst overlapping a range
//   answers its B with the range's response.
// * Burst rules, matched when the agent accepts an address: the n-th burst (or every
//   burst) whose ID and start address match gets, on a chosen beat (or every beat, or its
//   last), an error response and RPOISON on chosen 64-bit lanes, and may have its data
//   (read) or its B (write) withheld for a number of cycles or until released. A beat
//   rule holds the chosen beat only; a burst hold delays the whole burst. Every firing is
//   logged with its cycle so a test can check the alignment it wanted.
class ri_err_map;
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;   // inclusive
    bit [1:0]        resp; // SLVERR or DECERR; OKAY for a poison-only range
    bit              poison;
  } range_s;

  // Beat selectors of a burst rule.
  localparam int BEAT_ALL = -1;
  localparam int BEAT_LAST = -2;
  // Hold that lasts until release_all().
  localparam int HOLD_FOREVER = -1;

  typedef struct {
    bit              wr;        // 0: read burst rule, 1: write (B) rule
    int              id;        // AXI ID to match, -1 any
    longint unsigned lo;        // start address range of the burst (inclusive)
    longint unsigned hi;
    int              nth;       // which matching burst fires: 0 first, ..., -1 every one
    int              beat;      // read: beat index, BEAT_ALL or BEAT_LAST
    bit [1:0]        resp;      // response of the chosen beat / the B
    bit [15:0]       pois;      // read: RPOISON lanes of the chosen beat
    int              hold;      // cycles to withhold (0 none, HOLD_FOREVER until release)
    bit              hold_beat; // read: withhold only the chosen beat (else the burst)
    int              seen;      // matching bursts so far
    int              fired;     // bursts the rule was applied to
  } rule_s;

  // One application of a rule, logged by the agent.
  typedef struct {
    int              rule;
    bit              wr;
    int              id;
    longint unsigned addr;      // burst start address
    int              len;
    longint          t_addr;    // cycle the address was accepted
    longint          t_resp;    // cycle the chosen beat / B was accepted (-1 not yet)
  } fire_s;

  range_s rd[$];
  range_s wr[$];
  rule_s  rules[$];
  fire_s  fires[$];
  bit     released;  // release_all(): every hold ends

  function void add_rd(longint unsigned lo, longint unsigned hi, bit [1:0] resp, bit poison);
    rd.push_back('{lo: lo, hi: hi, resp: resp, poison: poison});
  endfunction

  function void add_wr(longint unsigned lo, longint unsigned hi, bit [1:0] resp);
    wr.push_back('{lo: lo, hi: hi, resp: resp, poison: 0});
  endfunction

  // Read burst rule; returns its index.
  function int add_rd_rule(int id, longint unsigned lo, longint unsigned hi, int nth, int beat,
                           bit [1:0] resp, bit [15:0] pois, int hold, bit hold_beat = 0);
    rule_s r;
    r.wr = 0;
    r.id = id;
    r.lo = lo;
    r.hi = hi;
    r.nth = nth;
    r.beat = beat;
    r.resp = resp;
    r.pois = pois;
    r.hold = hold;
    r.hold_beat = hold_beat;
    r.seen = 0;
    r.fired = 0;
    rules.push_back(r);
    return rules.size() - 1;
  endfunction

  // Write burst rule (B response and hold); returns its index.
  function int add_wr_rule(int id, longint unsigned lo, longint unsigned hi, int nth,
                           bit [1:0] resp, int hold);
    rule_s r;
    r.wr = 1;
    r.id = id;
    r.lo = lo;
    r.hi = hi;
    r.nth = nth;
    r.beat = BEAT_ALL;
    r.resp = resp;
    r.pois = '0;
    r.hold = hold;
    r.hold_beat = 0;
    r.seen = 0;
    r.fired = 0;
    rules.push_back(r);
    return rules.size() - 1;
  endfunction

  function void release_all();
    released = 1;
  endfunction

  function void clear();
    rd.delete();
    wr.delete();
    rules.delete();
    released = 0;
  endfunction

  // Called by the agent for every accepted address: the rule that applies to the burst,
  // or -1. The first matching rule whose count selects this burst wins.
  function int match(bit is_wr, int id, longint unsigned a, int len, longint t);
    foreach (rules[i]) begin
      if (rules[i].wr != is_wr) continue;
      if (rules[i].id >= 0 && rules[i].id != id) continue;
      if (a < rules[i].lo || a > rules[i].hi) continue;
      rules[i].seen++;
      if (rules[i].nth >= 0 && rules[i].seen - 1 != rules[i].nth) continue;
      rules[i].fired++;
      fires.push_back('{rule: i, wr: is_wr, id: id, addr: a, len: len, t_addr: t, t_resp: -1});
      return i;
    end
    return -1;
  endfunction

  // Whether beat b of a len+1 beat burst is a chosen beat of rule r.
  function bit beat_sel(int r, int b, int len);
    if (r < 0) return 0;
    if (rules[r].beat == BEAT_ALL) return 1;
    if (rules[r].beat == BEAT_LAST) return b == len;
    return b == rules[r].beat;
  endfunction

  // Response of a read beat covering bytes [a, a + n).
  function bit [1:0] rd_resp(longint unsigned a, int n);
    foreach (rd[i]) if (a <= rd[i].hi && a + n - 1 >= rd[i].lo && rd[i].resp != 0)
      return rd[i].resp;
    return 2'b00;
  endfunction

  // RPOISON of the 64-bit lane holding byte a.
  function bit rd_poison(longint unsigned a);
    longint unsigned l = a & ~longint'(7);
    foreach (rd[i]) if (l <= rd[i].hi && l + 7 >= rd[i].lo && rd[i].poison) return 1'b1;
    return 1'b0;
  endfunction

  function bit [1:0] wr_resp(longint unsigned a, int n);
    foreach (wr[i]) if (a <= wr[i].hi && a + n - 1 >= wr[i].lo) return wr[i].resp;
    return 2'b00;
  endfunction
endclass
