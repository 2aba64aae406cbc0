// Factory of the error-path tests (bus errors, poison, format checks, watchdog, injection
// and its register refusal, BF16 alignment checks, abort, races, latency, and the same
// paths under band streaming): maps a +TEST name to its class, or null when the name is
// not one of them. The test classes are included here, inside ri_tests_pkg.
`include "ri_test_err_base.svh"
`include "ri_test_err_rd_bus.svh"
`include "ri_test_err_wr_bus.svh"
`include "ri_test_err_rpoison.svh"
`include "ri_test_err_fmt.svh"
`include "ri_test_err_wdog.svh"
`include "ri_test_err_secded.svh"
`include "ri_test_err_sw_abort.svh"
`include "ri_test_err_stop.svh"
`include "ri_test_err_latency.svh"
`include "ri_test_err_fifo.svh"
`include "ri_test_err_race_ue.svh"
`include "ri_test_err_race_last.svh"
`include "ri_test_err_race_count.svh"
`include "ri_test_err_race_scrub.svh"
`include "ri_test_err_fatal_dq.svh"
`include "ri_test_err_rmw_ue.svh"
`include "ri_test_err_desc.svh"
`include "ri_test_err_fifo_res.svh"
`include "ri_test_err_inj_arm.svh"
`include "ri_test_err_inj_mid.svh"
`include "ri_test_desc_bf16.svh"
`include "ri_test_desc_int4.svh"
`include "ri_test_ext_err_base.svh"
`include "ri_test_ext_err_rd.svh"
`include "ri_test_ext_err_wr.svh"
`include "ri_test_ext_err_abort.svh"
`include "ri_test_ext_err_reset.svh"
`include "ri_test_ext_err_desc.svh"
`include "ri_test_ext_err_wdog.svh"

function automatic ri_test_base make_err_test(string name, ri_env e);
  ri_test_err_rd_bus      t_rd_bus;
  ri_test_err_wr_bus      t_wr_bus;
  ri_test_err_rpoison     t_rpoison;
  ri_test_err_fmt         t_fmt;
  ri_test_err_wdog        t_wdog;
  ri_test_err_secded      t_secded;
  ri_test_err_sw_abort    t_sw_abort;
  ri_test_err_stop        t_stop;
  ri_test_err_latency     t_latency;
  ri_test_err_fifo        t_fifo;
  ri_test_err_race_ue     t_race_ue;
  ri_test_err_race_last   t_race_last;
  ri_test_err_race_count  t_race_count;
  ri_test_err_race_scrub  t_race_scrub;
  ri_test_err_fatal_dq    t_fatal_dq;
  ri_test_err_rmw_ue      t_rmw_ue;
  ri_test_err_desc        t_desc;
  ri_test_err_fifo_res    t_fifo_res;
  ri_test_err_inj_arm     t_inj_arm;
  ri_test_err_inj_mid     t_inj_mid;
  ri_test_desc_bf16       t_desc_bf16;
  ri_test_desc_int4       t_desc_int4;
  ri_test_ext_err_rd      t_ext_rd;
  ri_test_ext_err_wr      t_ext_wr;
  ri_test_ext_err_abort   t_ext_abort;
  ri_test_ext_err_reset   t_ext_reset;
  ri_test_ext_err_desc    t_ext_desc;
  ri_test_ext_err_wdog    t_ext_wdog;
  case (name)
    "err_rd_bus": begin
      t_rd_bus = new(e, name);
      return t_rd_bus;
    end
    "err_wr_bus": begin
      t_wr_bus = new(e, name);
      return t_wr_bus;
    end
    "err_rpoison": begin
      t_rpoison = new(e, name);
      return t_rpoison;
    end
    "err_fmt": begin
      t_fmt = new(e, name);
      return t_fmt;
    end
    "err_wdog": begin
      t_wdog = new(e, name);
      return t_wdog;
    end
    "err_secded": begin
      t_secded = new(e, name);
      return t_secded;
    end
    "err_sw_abort": begin
      t_sw_abort = new(e, name);
      return t_sw_abort;
    end
    "err_stop": begin
      t_stop = new(e, name);
      return t_stop;
    end
    "err_latency": begin
      t_latency = new(e, name);
      return t_latency;
    end
    "err_fifo": begin
      t_fifo = new(e, name);
      return t_fifo;
    end
    "err_race_ue": begin
      t_race_ue = new(e, name);
      return t_race_ue;
    end
    "err_race_last": begin
      t_race_last = new(e, name);
      return t_race_last;
    end
    "err_race_count": begin
      t_race_count = new(e, name);
      return t_race_count;
    end
    "err_race_scrub": begin
      t_race_scrub = new(e, name);
      return t_race_scrub;
    end
    "err_fatal_dq": begin
      t_fatal_dq = new(e, name);
      return t_fatal_dq;
    end
    "err_rmw_ue": begin
      t_rmw_ue = new(e, name);
      return t_rmw_ue;
    end
    "err_desc": begin
      t_desc = new(e, name);
      return t_desc;
    end
    "err_fifo_res": begin
      t_fifo_res = new(e, name);
      return t_fifo_res;
    end
    "err_inj_arm": begin
      t_inj_arm = new(e, name);
      return t_inj_arm;
    end
    "err_inj_mid": begin
      t_inj_mid = new(e, name);
      return t_inj_mid;
    end
    "desc_bf16": begin
      t_desc_bf16 = new(e, name);
      return t_desc_bf16;
    end
    "desc_int4": begin
      t_desc_int4 = new(e, name);
      return t_desc_int4;
    end
    "ext_err_rd": begin
      t_ext_rd = new(e, name);
      return t_ext_rd;
    end
    "ext_err_wr": begin
      t_ext_wr = new(e, name);
      return t_ext_wr;
    end
    "ext_err_abort": begin
      t_ext_abort = new(e, name);
      return t_ext_abort;
    end
    "ext_err_reset": begin
      t_ext_reset = new(e, name);
      return t_ext_reset;
    end
    "ext_err_desc": begin
      t_ext_desc = new(e, name);
      return t_ext_desc;
    end
    "ext_err_wdog": begin
      t_ext_wdog = new(e, name);
      return t_ext_wdog;
    end
    default: return null;
  endcase
endfunction
