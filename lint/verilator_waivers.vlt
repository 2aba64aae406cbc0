`verilator_config
// Packages define constants and helpers for every configuration; a given configuration or
// unit uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The width helpers of ri_cfg_pkg take the whole configuration struct and read one or two
// of its fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ri_cfg_pkg.sv"
// The synchronized core reset is sampled asynchronously by exactly one flop chain: the
// capture flops of ri_reset_sync in ri_ras_top's ri_reset_cross (u_ras.u_core_rst_p.
// u_capture), so that a core reset no APB clock edge sees still starts the link reset of
// the register-access crossing. Every core-domain flop uses it synchronously. The waiver
// takes only an asynchronous use inside ri_reset_sync; the two other ri_reset_sync
// instances (ri_npu_top) take the raw reset inputs, which nothing samples synchronously.
// The warning names the net after whichever of its aliases the linter meets first.
lint_off -rule SYNCASYNCNET -file "*rtl/common/ri_reset_sync.sv"
// The word view in ri_ram_1r1w's macro branch (stored words and read register under the
// same names as in its flop branch) exists for testbenches that look at the stored words;
// the design never reads it, and the view drops the padding bits of the widest tile.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/ri_ram_1r1w.sv" -match "*'mem_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/ri_ram_1r1w.sv" -match "*'rdata_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/ri_ram_1r1w.sv" -match "*'word'*"
