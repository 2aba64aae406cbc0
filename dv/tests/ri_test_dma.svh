// ri_test_dma: random 3-D DMA loads and stores with random alignment on both sides.
// A word-aligned scratchpad area is first loaded with random data; then batches of random
// loads into it and stores out of it to fresh external regions run through a small ring
// (so it wraps). The model predicts every stored byte; gaps between rows and planes
// must stay unwritten.
class ri_test_dma extends ri_test_base;
  function new(ri_env e, string n);
    super.new(e, n);
    ring_log2 = 3;
  endfunction

  virtual task body();
    ri_gen_dma    g = new();
    int           area_n = (CFG.SPM_BYTES >= 65536) ? 16384 : 8192;
    int           area = spm_alloc(area_n);
    int           nbatch = 4;
    byte unsigned init                                             [];
    void'($value$plusargs("BATCHES=%d", nbatch));
    init = new[area_n];
    foreach (init[i]) init[i] = 8'($urandom);
    load_blob(area, init);
    submit();
    wait_done();
    for (int b = 0; b < nbatch; b++) begin
      int nops = $urandom_range(6, 3);
      for (int i = 0; i < nops; i++) begin
        ri_dma_op op = new();
        bit       dir = $urandom_range(1);
        if (i == nops - 1) dir = 1;  // every batch ends with a store
        g.max_row = (i % 3 == 0) ? 1200 : 200;
        do begin
          if (!g.randomize()) ri_log::error("ri_gen_dma: randomize() failed");
        end while (g.spm_extent() + 64 > area_n);
        if (dir == 0) begin
          longint ea = ext_alloc(
              g.planes * (g.rows * (g.row_bytes + g.ext_gap) + g.ext_pgap) + 4096
          );
          byte unsigned src[];
          src = new[g.planes * (g.rows * (g.row_bytes + g.ext_gap) + g.ext_pgap) + 4096];
          foreach (src[j]) src[j] = 8'($urandom);
          env.put_ext(ea, src);
          g.ext_off = g.ext_off % 64;
          g.apply(op, ea, area, 0);
        end else begin
          longint ea = ext_alloc(
              g.planes * (g.rows * (g.row_bytes + g.ext_gap) + g.ext_pgap) + 4096
          );
          g.apply(op, ea, area, 1);
        end
        ri_log::info(op.sprint());
        add_dma(op);
      end
      submit();
      wait_done();
    end
  endtask
endclass
