`verilator_config
// Packages define constants and helpers for every configuration; a given configuration or
// unit uses only part of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/*"
