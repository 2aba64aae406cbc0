// ri_test_ext_err_wr: a write error on a band store of a streaming layer (dataflow
// chapter, Band streaming: a write SLVERR/DECERR aborts). Four-band layers under
// 200-cycle memory:
//   1. the second burst of band 1's store answers SLVERR (band 2 computes and band 3
//      loads meanwhile);
//   2. a resident layer (compute and DMA store) runs clean after it;
//   3. the first burst of band 2's store of another streaming layer answers DECERR;
//   4. a streaming layer runs clean after it.
// Each failing layer: record ABORTED, class WR_BUS, err_addr the failing burst's address,
// err_info the store ID and BRESP; the record is written only after every outstanding
// load and store burst was answered (AXI monitor) and after the failing B; one flush; the
// bytes the block did store are the model's; the band index of the failing store, from the
// probe on the band sequencer, is the band aimed at. The test fails when the faulty B never
// came.
class ri_test_ext_err_wr extends ri_test_ext_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  function ri_layer shape();
    if (WBY == 32) return ext_conv1x1(8, 16, 64, 64, 32);
    return ext_conv1x1(8, 16, 16, 16, 8);
  endfunction

  task one(int bnd, int nth, bit [1:0] resp);
    ext_s   s;
    longint lo;
    longint hi;
    int     ru;
    longint t0;
    string  what = $sformatf("%s on band %0d's store", (resp == AXI_RESP_SLVERR) ? "SLVERR" :
                             "DECERR", bnd);
    s = queue_ext(shape(), 2, ri_gen_wmat::SP_RAND50);
    band_out_range(s, bnd, lo, hi);
    ru = env.errs.add_wr_rule(AXI_ID_STORE, lo, hi, nth, resp, 0);
    clear_first();
    env.prb.log_dense = 1;
    t0 = env.cycle();
    submit();
    outputs_partial(cmd_of(s.idx));
    wait_done();
    env.prb.log_dense = 0;
    if (env.errs.rules[ru].fired != 1 || env.errs.fires[env.errs.fires.size() - 1].t_resp < 0)
      ri_log::error({what, ": the failing B response was never sent"});
    else begin
      ri_err_map::fire_s f = env.errs.fires[env.errs.fires.size() - 1];
      longint t_rec;
      ri_log::info($sformatf("%s: burst %010h, B at %0d; %0d loads outstanding, %0d MAC %s",
                             what, f.addr, f.t_resp, ld_out_at(f.t_resp),
                             mac_in(f.t_resp - 50, f.t_resp + 50), "issues within 50 cycles"));
      check_case(what, s.idx, CPL_ABORTED, ERR_WR_BUS);
      check_log_case(what, ERR_WR_BUS, SRC_DMA);
      t_rec = check_drained(what, s.idx, f.t_resp);
      if (t_rec >= 0 && t_rec <= f.t_resp)
        ri_log::error($sformatf("%s: record at %0d not after the failing B at %0d", what, t_rec,
                                f.t_resp));
      void'(check_partial(what));
      void'(check_band_index(what, ERR_WR_BUS, t0, 1, bnd));
    end
  endtask

  virtual task body();
    ext_s    s;
    ri_layer l;
    int      idx;
    one(1, 1, AXI_RESP_SLVERR);
    // a resident layer after the abort
    l = (WBY == 32) ? conv1x1(4, 8, 40, 24) : conv1x1(3, 4, 12, 8);
    l = queue_layer_x(l, ri_gen_wmat::SP_RAND50);
    idx = next_idx() - 2;
    submit();
    wait_done();
    check_case("resident layer after the abort", idx, CPL_OK, ERR_NONE);
    one(2, 0, AXI_RESP_DECERR);
    s = queue_ext(shape(), 2, ri_gen_wmat::SP_RAND50, 0, 5);
    submit();
    wait_done();
    check_case("streaming layer after the abort", s.idx, CPL_OK, ERR_NONE);
  endtask
endclass
