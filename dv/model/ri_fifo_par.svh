// ri_fifo_par: the errors chapter's outcome of a single-shot INJ_FIFO injection (Internal
// FIFO parity: the table of IDs 0..35, their fields, classes and outcomes, and the
// paragraphs after it). outcome() gives, for an ID and the field bit inj_mask[6], the field
// that is really flipped (a storage with one field takes either value on that field), the
// report (class, source, detail), which command first writes the storage, and what happens
// to that command (abort, poisoned completion, rejected descriptor, fatal stop) under the
// ERR_POLICY in force; writes() says which command kind writes a storage. The reference
// model (inject_fifo) applies the outcome at the first command that writes the storage and
// predicts its record, the error log and the interrupts from it.
class ri_fifo_par;
  // Storage classes by the command that writes them first after the shot is armed, in a
  // test sequence of {compute, store, load} (commands run in order).
  localparam int W_NONE = -1;  // the storage is not written by these commands
  localparam int W_COMPUTE = 0;  // the compute command (loop nest, decoder, window, ...)
  localparam int W_STORE = 1;  // the store (first DMA task of the sequence)
  localparam int W_LOAD = 2;  // the load
  localparam int W_FETCH = 3;  // the next descriptor fetched (the compute's)
  localparam int W_AXI_WR = 4;  // the next AXI write burst: the compute's completion record
  localparam int W_CPL_B = 5;  // the next completion record's B: the compute's record

  // What the command that writes the storage does.
  localparam int O_NONE = 0;  // no effect (not written)
  localparam int O_ABORT = 1;  // the command aborts with the report's class
  localparam int O_POISON = 2;  // the command completes POISONED with the report's class
  localparam int O_REJECT = 3;  // its descriptor is rejected (ABORTED, RPOISON, tag 0)
  localparam int O_FATAL = 4;  // fatal: the block stops issuing, IRQ FATAL

  typedef struct {
    int        id;
    int        field;      // flipped field: 0 data, 1 control, -1 no storage
    int        cls;        // class of the unit's report
    int        src;        // its source
    int        writer;     // W_*
    int        outcome;    // O_*
    bit [31:0] info_mask;  // detail bits the chapter defines
    bit [31:0] info;
    bit        needs_res;  // the storage is written only by a residual command
    bit        needs_pwl;  // only by a command with act = 3
    bit        needs_int4;  // only by a compute command with INT4 weights (IDs 29, 30)
    bit        needs_acc_ue;  // only when an uncorrectable accumulator word is reported
  } out_s;

  // Fields of each ID: 1 data only, 2 control only, 3 both (errors chapter table).
  static function int fields(int id);
    case (id)
      0, 1, 2, 5, 6, 7, 8, 9, 10, 15, 24, 25, 27, 28, 31, 32, 33, 34, 35: return 2;
      16, 17, 19, 26, 30: return 1;
      3, 4, 11, 12, 13, 14, 18, 20, 21, 22, 23, 29: return 3;
      default: return 0;
    endcase
  endfunction

  static function int unit_src(int id);
    if (id == 29) return SRC_WSD;  // the decoder's scale-record queue, added after 28
    if (id == 30) return SRC_BSCH;  // the scheduler's scale-record buffer, added after 29
    if (id == 34 || id == 35) return SRC_WSD;  // the decoder's cursor valid bits, epoch
    if (id <= 2) return SRC_CP;
    if (id <= 10) return SRC_WSD;
    if (id <= 12) return SRC_AWIN;
    if (id <= 14) return SRC_BSCH;
    if (id == 15) return SRC_ACC;
    if (id <= 20) return SRC_VPP;
    return SRC_DMA;
  endfunction

  // Control state (CTRL_PAR, fatal): the control fields of IDs 23, 27 and 28 and the
  // storages 31 to 35 (client request FIFOs, completion B buffer, watchdog issue times,
  // the decoder's cursor valid bits and epoch).
  static function bit ctrl_state(int id);
    return id == 23 || id == 27 || id == 28 || (id >= 31 && id <= 35);
  endfunction

  // Outcome of a shot on storage id with inj_mask[6] = ctrl, ERR_POLICY pol.
  static function out_s outcome(int id, bit ctrl, int pol);
    out_s o;
    int   f = fields(id);
    o.id = id;
    o.needs_res = (id == 17);
    o.needs_pwl = (id == 19);
    o.needs_int4 = (id == 29 || id == 30);
    o.needs_acc_ue = (id == 15);
    o.info_mask = 32'hFFFF_FFFF;
    o.info = 0;
    if (f == 0) begin
      o.field = -1;
      o.cls = ERR_NONE;
      o.src = SRC_NONE;
      o.writer = W_NONE;
      o.outcome = O_NONE;
      return o;
    end
    o.field = (f == 1) ? 0 : (f == 2) ? 1 : int'(ctrl);
    o.src = unit_src(id);
    // class: the control fields of control state are fatal (CTRL_PAR)
    if (o.field == 0) o.cls = ERR_FIFO_DATA;
    else if (ctrl_state(id)) o.cls = ERR_CTRL_PAR;
    else o.cls = ERR_FIFO_CTRL;
    // who writes it first in {compute, store, load}: the descriptor fetch's AR request
    // enters the client request FIFO (31) and its grant the watchdog's issue-time FIFO of
    // the fetch ID (33) before any other write after the doorbell
    case (id)
      21: o.writer = W_LOAD;
      22, 24, 25, 26, 27: o.writer = W_STORE;
      23, 31, 33: o.writer = W_FETCH;
      28: o.writer = W_AXI_WR;
      32: o.writer = W_CPL_B;
      default: o.writer = W_COMPUTE;
    endcase
    // detail: the DMA engine gives the ID and the field, the scheduler an entry field (the
    // group's, the tile's or the record's: not predicted here)
    if (o.src == SRC_DMA) begin
      o.info_mask = 32'h1FF;
      o.info = 32'(id) | (32'(o.field) << 8);
    end else if (o.src == SRC_BSCH) o.info_mask = 0;
    // the command's outcome
    if (o.cls == ERR_CTRL_PAR) o.outcome = O_FATAL;
    else if (id == 23) o.outcome = O_REJECT;  // data: the descriptor arrives poisoned
    else if (o.cls == ERR_FIFO_CTRL) o.outcome = O_ABORT;
    else o.outcome = pol[POL_FIFO_DATA] ? O_ABORT : O_POISON;
    if (o.needs_acc_ue) begin
      // written only when an accumulator report is queued: the caller says whether
      // its commands make one (none of the test's do, see the test)
      o.writer = W_NONE;
      o.outcome = O_NONE;
    end
    return o;
  endfunction

  // The record of the writing command: status and class (and detail when chk).
  static function void expect_rec(out_s o, output int status, output int cls);
    case (o.outcome)
      O_ABORT: begin
        status = CPL_ABORTED;
        cls = o.cls;
      end
      O_POISON: begin
        status = CPL_POISONED;
        cls = o.cls;
      end
      O_REJECT: begin
        status = CPL_ABORTED;
        cls = ERR_RPOISON;
      end
      default: begin
        status = -1;
        cls = -1;
      end
    endcase
  endfunction

  // Command kinds of the reference model, for writes().
  localparam int K_COMPUTE = 0;  // resident compute command
  localparam int K_STORE = 1;  // DMA store (its scratchpad reads, W beats and B trackers)
  localparam int K_LOAD = 2;  // DMA load (its R beats and trackers)
  localparam int K_FETCH = 3;  // a descriptor fetch
  localparam int K_AXI_WR = 4;  // an AXI write burst (a store's first burst or a record)
  localparam int K_CPL_B = 5;  // the B response of a completion record write

  // Whether a command of kind k (a compute command with residual res, activation table
  // pwl, INT4 weights int4) writes storage id (the table's unit and storage column): the
  // loop nest, decoder, window, scheduler and post-processor storages by every resident
  // compute command (17 only with a residual, 19 only with the activation table, 29 and 30
  // only with INT4 weights); 15 by no command kind here (only when an uncorrectable
  // accumulator word is queued); 21 by a load; 22, 24, 26 and 27 by a store; 25 (the
  // realigner job FIFOs of both directions) by a load or a store; 23, 31 (its AR request)
  // and 33 (its grant's issue time) by the descriptor fetch; 28 by the first AXI write
  // burst; 32 by the B response of a completion record; 34 and 35 (the decoder's cursor
  // valid bits and epoch) by every resident compute command.
  static function bit writes(int id, int k, bit res = 0, bit pwl = 0, bit int4 = 0);
    case (k)
      K_COMPUTE:
      return (id <= 14 && id >= 0) || id == 16 || id == 18 || id == 20 || (id == 17 && res) ||
          (id == 19 && pwl) || ((id == 29 || id == 30) && int4) || id == 34 || id == 35;
      K_STORE: return id == 22 || id == 24 || id == 25 || id == 26 || id == 27;
      K_LOAD: return id == 21 || id == 25;
      K_FETCH: return id == 23 || id == 31 || id == 33;
      K_AXI_WR: return id == 28;
      K_CPL_B: return id == 32;
      default: return 0;
    endcase
  endfunction

  static function string wname(int w);
    case (w)
      W_COMPUTE: return "compute";
      W_STORE: return "store";
      W_LOAD: return "load";
      W_FETCH: return "descriptor fetch";
      W_AXI_WR: return "first AXI write";
      W_CPL_B: return "first record B";
      default: return "not written";
    endcase
  endfunction

  static function string oname(int v);
    case (v)
      O_ABORT: return "aborts";
      O_POISON: return "completes poisoned";
      O_REJECT: return "descriptor rejected";
      O_FATAL: return "fatal";
      default: return "no effect";
    endcase
  endfunction
endclass
