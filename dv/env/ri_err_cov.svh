// ri_err_cov: functional coverage of the error paths (test plan, error-path and race rows).
// cg_err is sampled once per error a test has checked (completion record or first-error
// capture): class, source unit, the ERR_POLICY bits in force and the record's status;
// cg_race once per race test trial whose cycle alignment the test has confirmed by its
// probe (band_load: the band-streaming race of a load error on band n+1 during band n's
// compute, hit by ext_err_rd_*; fp32_raw: two quad sums of one FP32 accumulator two
// cycles apart across a run of absent tiles, hit by bf16_race_cov_*). Coverage is read
// from the coverage database of a --coverage-user build.
class ri_err_cov;
  // Races of the requirements ("Acceptance"), numbered as in the test plan.
  localparam int RACE_UE_ABORT = 1;  // uncorrectable word in the cycle a command aborts
  localparam int RACE_LAST_BEAT = 2;  // bus error on the last beat, earlier beats written
  localparam int RACE_COUNT_PART = 3;  // count mismatch after part of the block row
  localparam int RACE_FP32_RAW = 4;  // back-to-back FP32 updates to one accumulator
  localparam int RACE_SCRUB_DMA = 5;  // scrubber corrects a word DMA writes
  localparam int RACE_BAND_LOAD = 6;  // band n+1's load fails while band n computes

  int cls;
  int src;
  int policy;
  int status;
  int race;
  int race_offset;  // cycle distance of the two events, clamped to -3..3

  covergroup cg_err;
    cp_cls: coverpoint cls {
      bins rd_bus = {ERR_RD_BUS};
      bins rpoison = {ERR_RPOISON};
      bins spm_ue = {ERR_SPM_UE};
      bins acc_ue = {ERR_ACC_UE};
      bins fifo_data = {ERR_FIFO_DATA};
      bins desc = {ERR_DESC};
      bins format = {ERR_FORMAT};
      bins wr_bus = {ERR_WR_BUS};
      bins timeout = {ERR_TIMEOUT};
      bins fifo_ctrl = {ERR_FIFO_CTRL};
      bins sw_abort = {ERR_SW_ABORT};
      bins dq_parity = {ERR_DQ_PARITY};
      bins hung = {ERR_HUNG};
    }
    cp_src: coverpoint src {
      bins cp = {SRC_CP};
      bins dma = {SRC_DMA};
      bins axi = {SRC_AXI};
      bins wsd = {SRC_WSD};
      bins bsch = {SRC_BSCH};
      bins awin = {SRC_AWIN};
      bins acc = {SRC_ACC};
      bins spm = {SRC_SPM};
      bins scrub = {SRC_SCRUB};
    }
    cp_policy: coverpoint policy {
      bins none = {0};
      bins rd_bus = {1};
      bins rpoison = {2};
      bins spm_ue = {4};
      bins acc_ue = {8};
      bins fifo_data = {16};
      bins several = {3, [5 : 7], [9 : 15], [17 : 31]};
    }
    cp_status: coverpoint status {bins ok = {0}; bins poisoned = {1}; bins aborted = {2};}
    x_cls_status: cross cp_cls, cp_status;
  endgroup

  covergroup cg_race;
    cp_race: coverpoint race {
      bins ue_abort = {RACE_UE_ABORT};
      bins last_beat = {RACE_LAST_BEAT};
      bins count_part = {RACE_COUNT_PART};
      bins fp32_raw = {RACE_FP32_RAW};
      bins scrub_dma = {RACE_SCRUB_DMA};
      bins band_load = {RACE_BAND_LOAD};
    }
    cp_offset: coverpoint race_offset {bins early = {[-3 : -1]}; bins zero = {0};
                                       bins late = {[1 : 3]};}
  endgroup

  function new();
    cg_err  = new();
    cg_race = new();
  endfunction

  function void sample_err(int c, int s, int pol, int st);
    cls    = c;
    src    = s;
    policy = pol;
    status = st;
    cg_err.sample();
  endfunction

  function void sample_race(int r, int off);
    race        = r;
    race_offset = (off < -3) ? -3 : (off > 3) ? 3 : off;
    cg_race.sample();
  endfunction
endclass
