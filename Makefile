# ============================================================================
# Makefile : lint, elab, test, coverage, model, synth, pnr and CI entry points
# ============================================================================

SHELL     := /bin/bash
MAKEFLAGS += --no-print-directory

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

# Lint tops. Left empty, every module in rtl/mr_*.sv and rtl/mem/*.sv is
# linted as its own top.
LINT_TOPS  ?= mr_top
TOP        ?= mr_top
ELAB_DIMS  ?= 2
# Yosys needs more than the machine's 24 GB for the whole top at full size,
# so every unit is elaborated alone at full size.
ELAB_UNITS ?= mr_rx mr_route mr_adapt mr_vcsel mr_ibuf mr_tile mr_col mr_tx mr_cong mr_csr
SYN_UNITS  ?= mr_rx mr_route mr_adapt mr_vcsel mr_ibuf mr_tile_slot mr_tile_slots mr_tile_switch mr_col mr_tx mr_cong mr_csr
# scripts/pnr.sh places mr_csr, mr_tile_slots and the crossbar of
# mr_tile_switch at TILE_DIM 2, and mr_ibuf, mr_col and mr_tile_switch as
# their own units. PNR_UNITS may run a few of them again, but make pnr
# reports and judges the whole list.
PNR_LIST   := mr_vcsel mr_adapt mr_tx mr_rx mr_route mr_cong mr_ibuf mr_csr mr_tile_slots mr_col mr_tile_switch
PNR_UNITS  ?= $(PNR_LIST)
PNR_GATE   ?= mr_tx
TEST_LIST  ?= dv/tests.txt
FULL_LIST  ?= dv/tests_full.txt
KNOWN_LIST ?= dv/known_failures.txt

# unit testbench build
DIM        ?= 8
SEED       ?= 1
ARGS       ?=

rtl_list = $(if $(filter 8,$(1)),rtl/mr_rtl.f,rtl/mr_td$(1).f)

# compiler cache
# Verilator's makefiles put OBJCACHE in front of every compile. The base
# folder lets the mutant copies under build/ hit the objects of the tree.
ifneq ($(shell command -v ccache),)
export OBJCACHE          ?= ccache
export CCACHE_DIR        ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR    ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: lint elab test test-full coverage model formal synth pnr pnr-top ci clean perf-latency \
        perf-uniform perf-hotspot perf-adaptive perf-hotspot-late perf-hotspot-cap

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

lint:
	@scripts/lint.sh $(LINT_TOPS)

elab:
	@status=0; \
	scripts/elab.sh $(TOP) $(ELAB_DIMS) || status=1; \
	for unit in $(ELAB_UNITS); do scripts/elab.sh $$unit 8 || status=1; done; \
	exit $$status

test:
	@scripts/run_tests.sh $(TEST_LIST) $(KNOWN_LIST)

# The unit and top2 entries run on coverage builds, and the merge reads their
# data.
coverage:
	@status=0; \
	TEST_FILTER='^(unit-|top2-)' scripts/run_tests.sh $(TEST_LIST) $(KNOWN_LIST) || status=1; \
	scripts/coverage.sh $(TEST_LIST) $(KNOWN_LIST) || status=1; \
	exit $$status

formal:
	@scripts/formal.sh

model:
	@test -f model/run.sh || { echo "FAIL  model/run.sh is missing"; exit 1; }
	@bash model/run.sh

synth:
	@scripts/synth.sh $(SYN_UNITS)

pnr:
	@status=0; \
	scripts/pnr.sh $(PNR_UNITS) || status=1; \
	scripts/pnr_report.sh $(PNR_LIST) || status=1; \
	scripts/pnr_gate.sh $(PNR_GATE) || status=1; \
	scripts/pnr_top.sh || status=1; \
	exit $$status

# mr_top at TILE_DIM 2: synthesis, reset from two random states, smoke on the netlist
pnr-top:
	@scripts/pnr_top.sh

# ----------------------------------------------------------------------------
# Unit testbench: make unit-<name> [DIM=2|4|8] [SEED=n] [ARGS=plusargs]
# ----------------------------------------------------------------------------

unit-%:
	@test -f dv/unit/$*/tb_$*.sv || { echo "FAIL  dv/unit/$*/tb_$*.sv is missing"; exit 1; }
	@mkdir -p build/unit
	@verilator --binary --timing --assert -j 2 \
	  --x-initial unique --x-assign unique \
	  --top-module tb_$* -Mdir build/unit/$*_td$(DIM) -o sim \
	  -f $(call rtl_list,$(DIM)) -f rtl/mr_chk.f \
	  $(filter %_pkg.sv,$(sort $(wildcard dv/unit/$*/*.sv))) \
	  $(filter-out %_pkg.sv,$(sort $(wildcard dv/unit/$*/*.sv))) \
	  >build/unit/$*_td$(DIM).build.log 2>&1 \
	  || { tail -n 30 build/unit/$*_td$(DIM).build.log; echo "FAIL  unit-$* build"; exit 1; }
	@# Verilator ends a run with its own report lines starting with "- ", so
	@# the PASS line is looked for above them.
	@build/unit/$*_td$(DIM)/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) $(ARGS) 2>&1 \
	  | tee build/unit/$*_td$(DIM).log; \
	  rc=$${PIPESTATUS[0]}; \
	  ((rc == 0)) || { echo "FAIL  unit-$* exit $$rc"; exit 1; }; \
	  grep -v '^- ' build/unit/$*_td$(DIM).log | tail -n 1 | grep -q PASS \
	  || { echo "FAIL  unit-$* ended without a PASS line"; exit 1; }

# ----------------------------------------------------------------------------
# CI: the test list, which holds lint and elab as one check each
# ----------------------------------------------------------------------------

ci:
	@mkdir -p build/ci; \
	pattern='^([0-9]+) passed, ([0-9]+) failed$$'; \
	scripts/run_tests.sh $(TEST_LIST) $(KNOWN_LIST) 2>&1 | tee build/ci/test.log; \
	rc=$${PIPESTATUS[0]}; \
	summary=$$(tail -n 1 build/ci/test.log); \
	if [[ $$summary =~ $$pattern ]]; then \
	  passed=$${BASH_REMATCH[1]}; \
	  failed=$${BASH_REMATCH[2]}; \
	  ((rc == 0 || failed > 0)) || failed=1; \
	else \
	  passed=0; \
	  failed=1; \
	fi; \
	echo "$$passed passed, $$failed failed"; \
	((failed == 0))

clean:
	rm -rf build

# ----------------------------------------------------------------------------
# TILE_DIM 8 and 4 tests and requirement figures, outside CI
# ----------------------------------------------------------------------------

test-full:
	@scripts/run_tests.sh $(FULL_LIST) $(KNOWN_LIST)

perf-latency perf-uniform perf-hotspot perf-adaptive:
	@bash dv/tb/run.sh 8 $@ 1

# same hot spot, last input held back for 5,000 cycles
perf-hotspot-late:
	@bash dv/tb/run.sh 8 hotspot-late 1

# same hot spot with GNT_CAP at 128
perf-hotspot-cap:
	@bash dv/tb/run.sh 8 hotspot-cap 1
