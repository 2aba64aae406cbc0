`verilator_config
// Packages define constants and helpers for every configuration; a given configuration or
// unit uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The width helpers of ri_cfg_pkg take the whole configuration struct and read one or two
// of its fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ri_cfg_pkg.sv"
