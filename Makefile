# Nobeoka-ROC build and test entry points
#
#   make ci                       what CI runs: lint, elab, formal and mutants
#                                 beside one test run built for coverage
#   make test T="name ..."        run only the named tests
#   make coverage                 every test on benches built for coverage,
#                                 with the verdicts and the line and branch
#                                 coverage of rtl/
#   make model                    Murphi models in model/*.m
#
# A shipped build is a file list rtl/nbk_<top>.f whose top module is
# nbk_<top>. lint and elab take every one of them; elab also takes
# F=<file list> TOP=<module> for a single build.
#
# Tests are registered by fragments dv/<area>/tests.mk, which this file
# includes. A fragment declares benches and tests:
#
#   BENCHES += link_tb
#   BENCH_link_tb_F     := dv/link/link_tb.f   (RTL, checkers and testbench)
#   BENCH_link_tb_TOP   := nbk_link_tb
#   BENCH_link_tb_FLAGS := -Wno-WIDTH          (optional, testbench waivers)
#   BENCH_link_tb_OPT   := -O1                 (optional, C++ optimization,
#                                               Verilator's default is -Os)
#   BENCH_link_tb_MK    := dv/link/build.mk    (optional, read after
#                                               Verilator's makefile)
#   BENCH_link_tb_MAIN  := dv/link/main.cpp    (optional, own C++ main in
#                                               place of Verilator's --main)
#   BENCH_link_tb_AFTER := link_design         (optional, a bench that must
#                                               be built first, see below)
#
#   TESTS += link_basic
#   TEST_link_basic_BENCH   := link_tb
#   TEST_link_basic_ARGS    := +seed=7 +test=basic
#   TEST_link_basic_TIMEOUT := 300             (optional, seconds of wall clock)
#   TEST_link_basic_XFAIL   := reason          (optional, known failure)
#   TEST_link_basic_NOCOVER := 1               (optional, no data for make coverage)
#
# A test without a bench gives TEST_<name>_CMD, a command run from the top
# of the tree. A bench list usually takes -f rtl/common.f, -f
# dv/common/checkers.f and the helpers in dv/common (nbk_tb_pkg.sv,
# nbk_tb.svh, nbk_tb_watchdog.sv). A bench is compiled once by Verilator
# with assertions on, random initial state and 1ns/1ps where a file sets no
# timescale. A test runs with +verilator+rand+reset+2 and
# +verilator+seed+N, where N comes from +seed=N in its arguments (1 if
# absent). It passes when it exits 0 and its log in build/test/ has a line
# "TEST PASSED" and no line with ERROR, %Error, FAILED or "Assertion
# failed". An XFAIL test still runs and is reported as XFAIL or XPASS
# without failing the run.

SHELL := bash
.DEFAULT_GOAL := test

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
YOSYS ?= yosys
RUMUR ?= rumur
RUMUR_FLAGS ?= --threads 2
CC ?= cc

TEST_TIMEOUT_DEFAULT := 600
# A wall-clock limit only stops a hung run; the testbench's cycle watchdog is
# the check. Coverage counting and a loaded machine both slow a run down, so
# the limits are stretched by this factor in a coverage run, which is also
# how mutant copies are built.
TIMEOUT_SCALE ?= $(if $(COVERAGE)$(MUTANT),4,1)
MODEL_TIMEOUT := 300
COVERAGE_GOAL := 90

# Verilator reuses a compiler cache when one is installed
OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

SHIPPED := $(sort $(wildcard rtl/nbk_*.f))
COMMON_MODULES := $(basename $(notdir $(wildcard rtl/common/*.v)))

# .v files are Verilog-2005
LANGUAGE_FLAGS := +1364-2005ext+v
VERILATOR_LINT := $(VERILATOR) --lint-only --quiet -Wall $(LANGUAGE_FLAGS) rtl/lint/verilator.vlt
SLANG_LINT := $(SLANG) --quiet --std 1364-2005 -Weverything -Werror -f rtl/lint/slang.f

BENCHES :=
TESTS :=
include $(sort $(wildcard dv/*/tests.mk formal/tests.mk))
include $(wildcard syn/syn.mk formal/formal.mk)

# Mutant copies build with warnings allowed, because a mutated line may
# change an expression width and that is not what the run is about
VERILATOR_SIM_FLAGS := --cc --exe --timing --assert --x-initial unique --x-assign unique \
  --timescale 1ns/1ps $(LANGUAGE_FLAGS) rtl/lint/verilator.vlt $(if $(MUTANT),-Wno-fatal)

ifdef COVERAGE
BENCH_DIR := $(BUILD)/cov/bench
TEST_DIR := $(BUILD)/cov/test
# Coverage keeps every vector whole, so a vector whose bits feed one another
# (a priority chain, or one bit from each of four transmitters) is reported
# as a loop that the normal build splits away
VERILATOR_SIM_FLAGS += --coverage-line --coverage-user -Wno-UNOPTFLAT
else
BENCH_DIR := $(BUILD)/bench
TEST_DIR := $(BUILD)/test
endif

SELECTED_TESTS := $(if $(T),$(T),$(TESTS))

# Large benches are split into this many C++ units. They compile under this
# make's job server, so JOBS bounds the compilers running at once.
OUTPUT_GROUPS ?= $(JOBS)

.PHONY: all lint lint-common lint-format elab elab-selftest test list-tests coverage ci model format format-check clean FORCE
FORCE:

all: lint test elab

# Lint

lint: lint-common lint-format
	@if [ -z "$(SHIPPED)" ]; then \
	  echo "lint: FAILED, no shipped build list rtl/nbk_*.f"; exit 1; \
	fi
	@status=0; \
	for list in $(SHIPPED); do \
	  top=$$(basename $$list .f); \
	  echo "lint: $$list (top $$top)"; \
	  $(VERILATOR_LINT) -f $$list --top-module $$top || status=1; \
	  $(SLANG_LINT) -f $$list --top $$top || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; fi; \
	exit $$status

lint-common:
	@status=0; \
	for module in $(COMMON_MODULES); do \
	  echo "lint: rtl/common/$$module.v"; \
	  $(VERILATOR_LINT) +incdir+rtl/include rtl/common/$$module.v --top-module $$module || status=1; \
	  $(SLANG_LINT) +incdir+rtl/include rtl/common/$$module.v --top $$module || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; fi; \
	exit $$status

# Elaboration

ELAB_LISTS := $(if $(F),$(F),$(SHIPPED))

elab:
	@if [ -z "$(ELAB_LISTS)" ]; then \
	  echo "elab: FAILED, no shipped build list rtl/nbk_*.f"; exit 1; \
	fi
	@mkdir -p $(BUILD)/elab
	@status=0; \
	for list in $(ELAB_LISTS); do \
	  top=$(if $(TOP),$(TOP),$$(basename $$list .f)); \
	  echo "elab: $$list (top $$top)"; \
	  if ELAB_F=$$list ELAB_TOP=$$top $(YOSYS) -q -l $(BUILD)/elab/$$top.log -c syn/elab.tcl \
	      > /dev/null 2>&1; then \
	    echo "elab: $$top clean"; \
	  else \
	    grep -E -A12 'ERROR|Warning' $(BUILD)/elab/$$top.log | head -60; \
	    echo "elab: $$top FAILED, see $(BUILD)/elab/$$top.log"; status=1; \
	  fi; \
	done; \
	exit $$status

# Each planted fault must stop elab with its own message, and the clean
# control case must pass
ELAB_FAULTS := $(basename $(notdir $(wildcard dv/common/elab_faults/*.v)))

elab-selftest:
	@mkdir -p $(BUILD)/elab-selftest
	@status=0; \
	for fault in $(ELAB_FAULTS); do \
	  source=dv/common/elab_faults/$$fault.v; \
	  expected=$$(sed -n 's|^// Expect: ||p' $$source); \
	  printf -- '-f rtl/common.f\n%s\n' $$source > $(BUILD)/elab-selftest/$$fault.f; \
	  if $(MAKE) --no-print-directory -s elab F=$(BUILD)/elab-selftest/$$fault.f TOP=$$fault \
	      BUILD=$(BUILD)/elab-selftest > $(BUILD)/elab-selftest/$$fault.out 2>&1; then \
	    if [ "$$expected" = clean ]; then echo "elab-selftest: $$fault passed"; \
	    else echo "elab-selftest: $$fault was not caught"; status=1; fi; \
	  elif [ "$$expected" = clean ]; then \
	    echo "elab-selftest: $$fault failed, see $(BUILD)/elab-selftest/elab/$$fault.log"; status=1; \
	  elif ! grep -q -F "$$expected" $(BUILD)/elab-selftest/elab/$$fault.log; then \
	    echo "elab-selftest: $$fault failed without \"$$expected\""; status=1; \
	  else \
	    echo "elab-selftest: $$fault caught"; \
	  fi; \
	done; \
	if [ -z "$(ELAB_FAULTS)" ]; then echo "elab-selftest: no planted faults"; status=1; fi; \
	exit $$status

# Tests

# Every unit bench sets BENCH_<name>_OPT to the level that gave the least
# build plus test processor time in make test COVERAGE=1 JOBS=2. Most unit
# tests are too short to repay an optimized build. The router bench took
# 93 s to build at -O0 and 327 s at -O1, while its 13 tests took 74 s and
# 18 s. Only the channel and timing benches run long enough for -O1 (the
# timing bench took 42 s plus 202 s at -O0, and 58 s plus 41 s at -O1).
bench_opt = $(BENCH_$(1)_OPT)

# Two tile benches with the same channel count hold the same chip library,
# which is most of their C++. Built at the same time, both compile it, so the
# second one waits for the first and takes the library from the compiler
# cache. The wait applies only when a cache is installed and both benches
# are needed by the selected tests.
SELECTED_BENCHES := $(sort $(foreach test,$(SELECTED_TESTS),$(TEST_$(test)_BENCH)))
bench_after = $(if $(OBJCACHE),$(filter $(BENCH_$(1)_AFTER),$(SELECTED_BENCHES)))

define BENCH_RULES
$$(BENCH_DIR)/$(1)/sim: FORCE $(if $(call bench_after,$(1)),| $$(BENCH_DIR)/$(call bench_after,$(1))/sim)
	@mkdir -p $$(BENCH_DIR)/$(1)
	@echo "build: $(1)"
	@start=$$$$SECONDS; \
	if ! $$(VERILATOR) $$(VERILATOR_SIM_FLAGS) --output-groups $$(OUTPUT_GROUPS) \
	    $$(if $$(BENCH_$(1)_MAIN),$$(abspath $$(BENCH_$(1)_MAIN)),--main) $$(BENCH_$(1)_FLAGS) -f $$(BENCH_$(1)_F) --top-module $$(BENCH_$(1)_TOP) \
	    --Mdir $$(BENCH_DIR)/$(1) -o sim > $$(BENCH_DIR)/$(1)/build.log 2>&1; then \
	  grep -E -A4 '%(Error|Warning)' $$(BENCH_DIR)/$(1)/build.log | head -60; \
	  echo "build: $(1) FAILED, see $$(BENCH_DIR)/$(1)/build.log"; exit 1; \
	fi; \
	if ! $$(MAKE) --no-print-directory -C $$(BENCH_DIR)/$(1) -f V$$(BENCH_$(1)_TOP).mk \
	    $$(if $$(BENCH_$(1)_MK),-f $$(abspath $$(BENCH_$(1)_MK))) \
	    $$(if $$(call bench_opt,$(1)),OPT_FAST='$$(call bench_opt,$(1))' OPT_GLOBAL='$$(call bench_opt,$(1))') \
	    >> $$(BENCH_DIR)/$(1)/build.log 2>&1; then \
	  grep -E -B2 -A4 'error' $$(BENCH_DIR)/$(1)/build.log | head -60; \
	  echo "build: $(1) FAILED in C++, see $$(BENCH_DIR)/$(1)/build.log"; exit 1; \
	fi; \
	times > $$(BENCH_DIR)/$(1)/build.times; \
	echo "build: $(1) done ($$$$((SECONDS - start)) s, $$$$(scripts/cpu_seconds.sh $$(BENCH_DIR)/$(1)/build.times) s CPU)"

bench-$(1): $$(BENCH_DIR)/$(1)/sim
.PHONY: bench-$(1)
endef

test_seed = $(or $(patsubst +seed=%,%,$(filter +seed=%,$(TEST_$(1)_ARGS))),1)
test_command = $(if $(TEST_$(1)_BENCH),$(BENCH_DIR)/$(TEST_$(1)_BENCH)/sim \
  +verilator+rand+reset+2 +verilator+seed+$(call test_seed,$(1)) \
  $(if $(COVERAGE),$(if $(TEST_$(1)_NOCOVER),,+verilator+coverage+file+$(TEST_DIR)/$(1).dat)) \
  $(TEST_$(1)_ARGS),$(TEST_$(1)_CMD))

define TEST_RULES
$$(TEST_DIR)/$(1).result: $(if $(TEST_$(1)_BENCH),$$(BENCH_DIR)/$(TEST_$(1)_BENCH)/sim) FORCE
	@mkdir -p $$(TEST_DIR)
	@scripts/run_test.sh $(1) $$(TEST_DIR) $$$$(( $(or $(TEST_$(1)_TIMEOUT),$(TEST_TIMEOUT_DEFAULT)) * $(TIMEOUT_SCALE) )) \
	  "$(TEST_$(1)_XFAIL)" $$(call test_command,$(1))

test-$(1): $$(TEST_DIR)/$(1).result
.PHONY: test-$(1)
endef

$(foreach bench,$(sort $(BENCHES)),$(eval $(call BENCH_RULES,$(bench))))
$(foreach test,$(sort $(TESTS)),$(eval $(call TEST_RULES,$(test))))

# Tests run in parallel. A bench that does not build leaves its tests
# without a result, and the summary counts them as failed. Tile tests take
# minutes each, so they are queued first and start as soon as their bench is
# built, and the unit benches and tests fill the other cores meanwhile. Make
# starts ready goals in the order given, so the tile tests go longest first
# (LONG_TESTS, by processor time in a coverage run) and the last to start
# are short ones.
LONG_TESTS := tile_lost_summaries tile_burst_syncs tile_burst_syncs_sparse tile_cross_channel_run tile_cross_four_syncs tile_cross_one_sync tile_overflow_stream tile_overflow_combined tile_failover tile_align_4x4 \
  tile_route_change tile_modes_counters tile_ports_prbs tile_cut_one_way tile_time_marker tile_triggered tile_modes_port_test tile_modes_stream tile_modes_combined \
  tile_buffer_full tile_modes_triggered tile_resets_chip tile_resets_link tile_ports_counters \
  tile_route_hold_commands tile_ports_loopback tile_trig_route tile_stream tile_modes_drops \
  tile_link_reset tile_bitflips tile_bootstrap_regs tile_modes_periodic tile_backpressure \
  tile_buffer_stale tile_modes_cross_only tile_sync_pending tile_time_wrap tile_align \
  tile_repick_relock tile_route_stale_probe tile_modes_exact_latency tile_hop_loop tile_chip_reset \
  tile_probe_step tile_queue_overflow tile_overflow_saturate
LONG_BENCHES := tile_2x10 tile_4x4 tile_2x2 tile_2x2_8 tile_1x1
tests_on = $(foreach test,$(2),$(if $(filter $(1),$(TEST_$(test)_BENCH)),$(test)))
LONG_BENCH_TESTS := $(foreach bench,$(LONG_BENCHES),$(call tests_on,$(bench),$(SELECTED_TESTS)))
QUEUED_TESTS := $(filter $(LONG_BENCH_TESTS),$(LONG_TESTS)) \
  $(filter-out $(LONG_TESTS),$(LONG_BENCH_TESTS)) \
  $(filter-out $(LONG_BENCH_TESTS),$(SELECTED_TESTS))

test:
	@if [ -z "$(strip $(SELECTED_TESTS))" ]; then echo "test: FAILED, no test registered"; exit 1; fi
	@mkdir -p $(TEST_DIR)
	@rm -f $(foreach test,$(SELECTED_TESTS),$(TEST_DIR)/$(test).result $(TEST_DIR)/$(test).dat)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(QUEUED_TESTS)) || true
	@scripts/test_summary.sh $(TEST_DIR) $(SELECTED_TESTS)

list-tests:
	@printf '%s\n' $(sort $(TESTS))

# Line and branch coverage of rtl/ over the selected tests (every test by
# default), run once on benches built with coverage, which also give the
# verdicts. A failed test fails the target after the coverage is reported.
# Checkers are assertions, not design. nbk_chip, nbk_merge_group and nbk_config hold only
# instances and continuous assignments, for which Verilator makes no line or
# branch points, so they would show as never simulated.
COVERAGE_EXCLUDE := *_checker.sv rtl/top/nbk_chip.v rtl/hitpath/nbk_merge_group.v rtl/config/nbk_config.v
# A test with TEST_<name>_NOCOVER set checks the cover points themselves on a
# made-up stimulus, so its data is left out.
COVERAGE_TESTS := $(foreach test,$(SELECTED_TESTS),$(if $(TEST_$(test)_BENCH),$(if $(TEST_$(test)_NOCOVER),,$(test))))

coverage:
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	mkdir -p $(BUILD)/cov; \
	rm -f $(BUILD)/cov/merged.dat; \
	data=; \
	for test in $(COVERAGE_TESTS); do \
	  if [ -f $(BUILD)/cov/test/$$test.dat ]; then data="$$data $(BUILD)/cov/test/$$test.dat"; \
	  else echo "coverage: no data from $$test"; fi; \
	done; \
	if [ -z "$$data" ]; then echo "coverage: FAILED, no coverage data"; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(BUILD)/cov/merged.dat $$data || exit 1; \
	$(PYTHON) scripts/coverage_summary.py $(BUILD)/cov/merged.dat --root rtl/ \
	  $(foreach file,$(COVERAGE_EXCLUDE),--exclude '$(file)') --goal $(COVERAGE_GOAL) || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; fi; \
	exit $$status

# CI runs the tests once, on benches built with coverage, so that one run
# gives both the verdicts and the coverage. Lint, elab and the proofs run
# beside the tests, and the mutants at a lower priority, so the tile tests
# keep their cores and the mutants take the ones left idle. A mutant row
# starts when its test has passed in this run, whose bench then serves the
# copy from the compiler cache. The other steps' output follows the tests'
# output, and the last line gives the processor time of every step.
CI_STEPS := lint elab formal mutants

ci:
	@mkdir -p $(BUILD)/ci
	@start=$$SECONDS; status=0; \
	for step in $(CI_STEPS); do \
	  priority=0; options=; \
	  if [ $$step = mutants ]; then priority=10; options=MUTANTS_BESIDE=1; fi; \
	  ( begin=$$SECONDS; nice -n $$priority $(MAKE) --no-print-directory $$step $$options; code=$$?; \
	    times > $(BUILD)/ci/$$step.times; \
	    echo "ci: $$step finished in $$((SECONDS - begin)) s," \
	      "$$(scripts/cpu_seconds.sh $(BUILD)/ci/$$step.times) s CPU"; \
	    exit $$code ) > $(BUILD)/ci/$$step.log 2>&1 & \
	  eval "pid_$$step=$$!"; \
	done; \
	( $(MAKE) --no-print-directory coverage; code=$$?; \
	  times > $(BUILD)/ci/coverage.times; exit $$code ) || status=1; \
	mkdir -p $(BUILD)/cov/test && touch $(BUILD)/cov/test/run.over; \
	echo "ci: tests and coverage finished in $$((SECONDS - start)) s," \
	  "$$(scripts/cpu_seconds.sh $(BUILD)/ci/coverage.times) s CPU"; \
	for step in $(CI_STEPS); do \
	  eval "pid=\$$pid_$$step"; \
	  wait $$pid || status=1; \
	  cat $(BUILD)/ci/$$step.log; \
	done; \
	times > $(BUILD)/ci/total.times; \
	cpu=$$(scripts/cpu_seconds.sh $(BUILD)/ci/total.times); \
	if [ -z "$$cpu" ]; then echo "ci: FAILED, no processor time"; status=1; fi; \
	echo "ci: finished in $$((SECONDS - start)) s, $$cpu s CPU in all steps"; \
	exit $$status

# Murphi models, each cut off after five minutes
MODELS ?= $(wildcard model/*.m)

model:
	@if [ -z "$(MODELS)" ]; then echo "model: FAILED, no model/*.m"; exit 1; fi
	@command -v $(RUMUR) > /dev/null || { apt-get update -qq && apt-get install -y -qq rumur; }
	@mkdir -p $(BUILD)/model
	@status=0; \
	for model in $(MODELS); do \
	  name=$$(basename $$model .m); \
	  echo "model: $$model"; \
	  if ! $(RUMUR) $(RUMUR_FLAGS) --output $(BUILD)/model/$$name.c $$model; then \
	    echo "model: $$name FAILED to translate"; status=1; continue; \
	  fi; \
	  if ! $(CC) -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; then \
	    echo "model: $$name FAILED to compile"; status=1; continue; \
	  fi; \
	  timeout $(MODEL_TIMEOUT) $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1; \
	  code=$$?; \
	  tail -n 12 $(BUILD)/model/$$name.log; \
	  if [ $$code -eq 124 ]; then \
	    echo "model: $$name FAILED, over $(MODEL_TIMEOUT) s"; status=1; \
	  elif [ $$code -ne 0 ]; then \
	    echo "model: $$name FAILED, see $(BUILD)/model/$$name.log"; status=1; \
	  else \
	    echo "model: $$name passed"; \
	  fi; \
	done; \
	exit $$status

# Mutants listed in dv/mutants/mutants.tsv, or only the rows named in
# ROWS="M001 M007". Copies build as in make coverage. MUTANTS_BESIDE=1 takes
# the baseline from a coverage run started at the same time, as in make ci.
mutants:
	@$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --output-groups $(OUTPUT_GROUPS) \
	  $(if $(MUTANTS_BESIDE),--beside $(BUILD)/cov/test) $(addprefix --id ,$(ROWS))

# Verible formatting. make lint checks every RTL source and checker.
FORMAT_FILES := $(wildcard rtl/*/*.v rtl/*/*.sv dv/*/*.sv)
RTL_FORMAT_FILES := $(wildcard rtl/*/*.v rtl/*/*.sv)
VERIBLE_FORMAT ?= verible-verilog-format

lint-format:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint: FAILED, $(VERIBLE_FORMAT) not found"; exit 1; }
	@status=0; \
	for file in $(RTL_FORMAT_FILES); do \
	  if ! $(VERIBLE_FORMAT) --flagfile=.verible-format --verify $$file > /dev/null 2>&1; then \
	    echo "lint: $$file is not formatted (make format)"; status=1; \
	  fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint: FAILED, formatting"; else echo "lint: Verible format of $(words $(RTL_FORMAT_FILES)) RTL files clean"; fi; \
	exit $$status

format:
	verible-verilog-format --flagfile=.verible-format --inplace $(FORMAT_FILES)

format-check:
	verible-verilog-format --flagfile=.verible-format --inplace --verify $(FORMAT_FILES)

clean:
	rm -rf $(BUILD)
