// ri_test_fp8_ext: band streaming (ext_io) of layers with FP8 operands (formats chapter,
// Band streaming and FP8 layers: one byte per element, so out_pix_pitch = out_c and the
// INT8 address rules), as ri_test_ext runs it: both buffer pairs loaded with random bytes,
// the resident operands (FP8 weight image, binary32 parameter records, table, FP8
// residual of the output format) loaded, the FP8 input tensor in external memory at any
// alignment, the command, DMA stores of both buffer pairs; the scoreboard checks the
// external output rows, the buffers and the record against the model, and each layer's
// model result is compared with a resident run of the same layer in a second model. Layer
// i takes the operand pair i mod 4 (bit 0 activations, bit 1 weights E5M2) and the output
// i mod 5 (INT8, BF16, E4M3, E5M2 saturating, E5M2 infinity). Plusargs of ri_test_ext
// (+MODE, +K, +SPARSITY, +LAYERS, +BAND, +MINBANDS, +RES, +ACT).
class ri_test_fp8_ext extends ri_test_ext;
  function new(ri_env e, string n);
    super.new(e, n);
    max_cycles = 3000000;
  endfunction

  virtual task body();
    read_ext_args();
    g.fp8 = 1;
    g.dtype = DT_INT8;
    for (int i = 0; i < nlayers; i++) begin
      int o = i % 5;
      g.act_e5m2 = i[0];
      g.wt_e5m2 = i[1];
      g.out_fmt = (o == 1);
      g.out_fp8 = (o >= 2);
      g.out_e5m2 = (o >= 3);
      g.e5m2_inf = (o == 4);
      run_ext_layer(i);
      if (!env.model.last_layer.fp8) ri_log::error("the band layer has no FP8 operands");
    end
  endtask
endclass
