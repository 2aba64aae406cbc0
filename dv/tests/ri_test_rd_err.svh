// ri_test_rd_err: read errors on DMA loads under the default policy (poison and
// continue). One load meets SLVERR on part of its range (every lane of an erroring beat
// is poisoned), one meets DECERR, one meets RPOISON on single 64-bit lanes with an
// unaligned destination (a scratchpad lane is poisoned when any of its bytes came from a
// poisoned lane). Word-aligned stores then carry the poison out on WPOISON. Records:
// status POISONED, the load's error class, poisoned-lane counts. The first-error capture
// must hold the first read error.
class ri_test_rd_err extends ri_test_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  virtual task body();
    int n = 2048;
    int area = spm_alloc(4 * n);
    byte unsigned init[];
    byte unsigned src[];
    longint e1;
    longint e2;
    longint e3;
    ri_dma_op op;
    bit [31:0] v;
    init = new[4 * n];
    foreach (init[i]) init[i] = 8'($urandom);
    load_blob(area, init);
    submit();
    wait_done();
    src = new[n + 64];
    // SLVERR on a few beats in the middle of the first source
    e1 = ext_alloc(n + 64);
    foreach (src[i]) src[i] = 8'($urandom);
    env.put_ext(e1, src);
    env.errs.add_rd(e1 + 200, e1 + 200 + $urandom_range(3 * WBY), AXI_RESP_SLVERR, 0);
    // DECERR near the end of the second
    e2 = ext_alloc(n + 64);
    foreach (src[i]) src[i] = 8'($urandom);
    env.put_ext(e2, src);
    env.errs.add_rd(e2 + n - 3 * WBY, e2 + n - 3 * WBY, AXI_RESP_DECERR, 0);
    // RPOISON on single lanes of the third, loaded to an unaligned destination
    e3 = ext_alloc(n + 64);
    foreach (src[i]) src[i] = 8'($urandom);
    env.put_ext(e3, src);
    env.errs.add_rd(e3 + 64, e3 + 71, AXI_RESP_OKAY, 1);
    env.errs.add_rd(e3 + 1000, e3 + 1000, AXI_RESP_OKAY, 1);
    op = new();
    op.ext_addr = e1;
    op.spm_addr = area;
    op.row_bytes = n / 2;
    add_dma(op);
    op = new();
    op.ext_addr = e2;
    op.spm_addr = area + n;
    op.row_bytes = n;
    add_dma(op);
    op = new();
    op.ext_addr = e3 + 8;
    op.spm_addr = area + 2 * n + 3;
    op.row_bytes = n - 16;
    add_dma(op);
    submit();
    wait_done();
    env.apb.rd(REG_ERR_FIRST0, v);
    if (!v[0] || v[11:8] != ERR_RD_BUS)
      ri_log::error($sformatf("ERR_FIRST0 %08h: expected a valid RD_BUS capture", v));
    begin
      bit [31:0] f1;
      bit [31:0] f2;
      bit [31:0] f3;
      env.apb.rd(REG_ERR_FIRST1, f1);
      env.apb.rd(REG_ERR_FIRST2, f2);
      env.apb.rd(REG_ERR_FIRST3, f3);
      void'(env.model.elog.check("read errors", v, f1, f2, f3));
    end
    store_blob(area, 3 * n);
    submit();
    wait_done();
  endtask
endclass
