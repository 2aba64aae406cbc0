`verilator_config
// Code-coverage exclusions of make coverage (dv/bin/coverage.py). Only code that no
// simulation of a correct design can reach is excluded; line numbers follow the files.
// A covergroup bin is excluded by a comment line "// coverage_bin_off GROUP.POINT.BIN: reason"
// (a glob; Verilator reads it as a comment, coverage.py applies it and fails when an
// excluded bin is hit).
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
//
// Test-plan covergroup bins that no correct design can reach (errors chapter). The cross
// of cg_err counts completion records only (a first-error capture samples no status). A
// record that names a data error is POISONED or ABORTED; a command error (a record-write
// WR_BUS is logged only) always aborts its command; a fatal error writes no record for the
// executing command.
// coverage_bin_off cg_err.x_cls_status.rd_bus_x_ok: data error, never OK
// coverage_bin_off cg_err.x_cls_status.rpoison_x_ok: data error, never OK
// coverage_bin_off cg_err.x_cls_status.spm_ue_x_ok: data error, never OK
// coverage_bin_off cg_err.x_cls_status.acc_ue_x_ok: data error, never OK
// coverage_bin_off cg_err.x_cls_status.fifo_data_x_ok: data error, never OK
// coverage_bin_off cg_err.x_cls_status.desc_x_[op]*: command error, always ABORTED
// coverage_bin_off cg_err.x_cls_status.format_x_[op]*: command error, always ABORTED
// coverage_bin_off cg_err.x_cls_status.wr_bus_x_[op]*: command error, always ABORTED
// coverage_bin_off cg_err.x_cls_status.timeout_x_[op]*: command error, always ABORTED
// coverage_bin_off cg_err.x_cls_status.fifo_ctrl_x_[op]*: command error, always ABORTED
// coverage_bin_off cg_err.x_cls_status.sw_abort_x_[op]*: command error, always ABORTED
// coverage_bin_off cg_err.x_cls_status.dq_parity_x_*: fatal error, no record
// coverage_bin_off cg_err.x_cls_status.hung_x_*: fatal error, no record
// coverage_bin_off cg_band.cp_wait_in.no: every band-streaming command's compute stage waits on input buffer 0 while band 0 loads, so PERF_BAR_IN always advances (dataflow chapter, Band streaming)
// coverage_bin_off cg_band.cp_wait_store.no: every band-streaming command's store stage waits on output buffer 0 while band 0 computes, so PERF_BAR_STORE always advances
