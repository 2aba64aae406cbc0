# Rialto-NPU build targets. Every target runs from the repository root.
#   make lint      Verilator -Wall and slang on both configurations, Verible syntax and
#                  format check, C driver with -Wall -Werror
#   make test      self-checking unit and top-level tests (dv/**/tests.list) but those
#                  named in dv/regress.list; with COVERAGE=1 the top-level builds carry
#                  coverage and keep its data for make coverage (one build serves both,
#                  assertions on)
#   make regress   the long tests of dv/regress.list (random seeds, long Vision-inference
#                  runs), outside CI; a release passes make test and make regress
#   make elab      Yosys (read_slang) elaboration checks on both configurations, the
#                  reset crossings of ri_ras_top (lint/reset_xdomain.tcl) and its
#                  gate-level netlist started from X in Icarus at APB 300 and 100 MHz
#                  (lint/ras_xreset.tcl, dv/gls/ri_ras_xreset_tb.sv)
#   make formal    SymbiYosys proofs: bank arbiter, descriptor queue, outstanding counters
#   make coverage  line and branch coverage of the RTL and the test plan's cover points from
#                  the top-level tests; fails below 90 % or on a bin not hit; with
#                  COVERAGE=1 it reports from the data of make test COVERAGE=1
#   make synth     ASAP7 synthesis and setup timing of every unit and the whole block (not in CI)
#                  (SYN_JOBS unit runs at a time, default 1)
#   make pnr       ASAP7 placement and routing of Sensor-hub unit by unit, then make gls
#                  (not in CI)
#   make gls       gate-level checks of the Sensor-hub netlist of make synth (not in CI)
#   make format    rewrite the RTL in the project's Verible format
#   make mutants   plant the faults of dv/mutants/mutants.txt in copies (one build per
#                  testbench and configuration, NUM builds at a time, default 2) and run
#                  each against its test (JOBS runs at a time)
SHELL     := /bin/bash
CONFIGS   := 0 1
RTL_F     := rtl/ri_npu.f
TOP       := ri_npu_top
RTL_SRCS   = $(shell find rtl -name '*.sv' | sort)
JOBS      ?= $(shell nproc)
NUM       ?= 2
SYN_JOBS  ?= 1
COV_DIR   ?= build/cov_test
COVERAGE  ?=
export TMPDIR := /tmp
# Yosys 0.69's multithreaded opt_clean crashes now and then on the whole design (a segfault
# or a double free, two to three runs in seven when the machine is loaded); every Yosys
# run started from here is single-threaded.
export YOSYS_MAX_THREADS := 1

.PHONY: all lint lint-verilator lint-slang lint-format lint-sw lint-mutants test regress elab \
        formal coverage synth pnr gls format mutants clean

all: lint test elab formal

lint: lint-verilator lint-slang lint-format lint-sw lint-mutants

lint-verilator:
	@for c in $(CONFIGS); do \
	  echo "verilator -Wall CONFIG=$$c"; \
	  verilator --lint-only -Wall lint/verilator_waivers.vlt -f $(RTL_F) \
	    --top-module $(TOP) -GCONFIG=$$c || exit 1; \
	done

lint-slang:
	@for c in $(CONFIGS); do \
	  echo "slang CONFIG=$$c"; \
	  slang --quiet -f $(RTL_F) --top $(TOP) -G CONFIG=$$c || exit 1; \
	done

# verible-verilog-format passes a file it cannot parse, so every file is parsed first.
lint-format:
	@echo "verible-verilog-syntax, verible-verilog-format --verify"
	@for f in $(RTL_SRCS); do \
	  verible-verilog-syntax $$f || exit 1; \
	  verible-verilog-format --flagfile lint/verible_format.flags --verify $$f || exit 1; \
	done

lint-sw:
	@echo "gcc -Wall -Wextra -Werror sw/"
	@mkdir -p build/sw && gcc -std=c99 -Wall -Wextra -Werror -pedantic -Isw \
	  -c sw/ri_npu_drv.c -o build/sw/ri_npu_drv.o

# the mutant table's rows must still name existing lines (a row to redraw fails here)
lint-mutants:
	@echo "mutant table against the RTL"
	@python3 dv/bin/mutants.py --check

test:
	python3 dv/bin/runtests.py --jobs $(JOBS) $(if $(COVERAGE),--cov-dir $(COV_DIR))

regress:
	python3 dv/bin/runtests.py --suite regress --jobs $(JOBS)

elab:
	@for c in $(CONFIGS); do \
	  echo "yosys elaboration CONFIG=$$c"; \
	  CONFIG=$$c yosys -q -c lint/elab.tcl || exit 1; \
	  CONFIG=$$c yosys -q -c lint/reset_xdomain.tcl || exit 1; \
	  echo "four-state reset run of the ri_ras_top netlist CONFIG=$$c"; \
	  CONFIG=$$c yosys -q -c lint/ras_xreset.tcl || exit 1; \
	  x=build/xreset/ri_ras_xreset_$$c; \
	  iverilog -g2012 -Wall -Wno-timescale -o $$x.vvp -c $$x.f rtl/pkg/ri_reg_pkg.sv \
	    dv/gls/ri_ras_xreset_tb.sv >$$x.comp 2>&1 || { cat $$x.comp; exit 1; }; \
	  [ ! -s $$x.comp ] || { cat $$x.comp; echo "iverilog warned: FAIL"; exit 1; }; \
	  for s in "300 11 14" "100 32 8"; do \
	    set -- $$s; l=$${x}_apb$$1.log; \
	    vvp -n $$x.vvp +APB_MHZ=$$1 +CORE_RST=$$2 +APB_RST=$$3 >$$l 2>&1; rc=$$?; \
	    grep -v ": read \|: write " $$l; \
	    [ $$rc -eq 0 ] && grep -qx "RESULT: PASS" $$l || exit 1; \
	  done; \
	done

formal:
	bash dv/formal/run_formal.sh

coverage:
	python3 dv/bin/coverage.py --jobs $(JOBS) $(if $(COVERAGE),--reuse $(COV_DIR))

synth:
	bash syn/run_synth.sh --jobs $(SYN_JOBS)

pnr:
	bash syn/run_pnr.sh
	$(MAKE) gls

gls:
	bash syn/run_gls.sh

mutants:
	nice -n 10 python3 dv/bin/mutants.py --jobs $(JOBS) --build-par $(NUM)

format:
	verible-verilog-format --flagfile lint/verible_format.flags --inplace $(RTL_SRCS)

clean:
	rm -rf build
