`verilator_config
// Packages define constants and helpers for every configuration; a given configuration or
// unit uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The width helpers of ri_cfg_pkg take the whole configuration struct and read one or two
// of its fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ri_cfg_pkg.sv"
// The synchronized core reset is sampled asynchronously by exactly one flop chain: the
// APB-domain reset synchronizer inside ri_ras_top, so that a core reset no APB clock edge
// sees still resets the register-access crossing. Every core-domain flop uses it
// synchronously; Verilator names whichever synchronous user it meets first.
lint_off -rule SYNCASYNCNET -file "*" -match "*i_rst_n*"
