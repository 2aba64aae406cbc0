`verilator_config
// Code-coverage exclusions of make coverage (dv/bin/coverage.py). Only code that no
// simulation of a correct design can reach is excluded; line numbers follow the files.
//
// Immediate-assertion blocks of the common cells (inside `ifndef SYNTHESIS, so not part of
// the synthesized logic). Each is guarded by if (!$isunknown(...)); Verilator simulates two
// states, so $isunknown is always 0 and the implicit else arm of the guard never runs.
coverage_off -file "*rtl/common/ri_parity.sv" -lines 18-25
coverage_off -file "*rtl/common/ri_popcount.sv" -lines 37-44
coverage_off -file "*rtl/common/ri_secded_dec.sv" -lines 53-62
//
// Elaboration-time functions of the RAM wrappers (macro choice from the parameters): they run
// only to compute constants, never during simulation.
coverage_off -file "*rtl/common/ri_ram_1p.sv" -lines 52-70
coverage_off -file "*rtl/common/ri_ram_1r1w.sv" -lines 47-65
