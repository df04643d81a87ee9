# Synthesis, layout and gate-level targets on IHP SG13G2
#
#   make synth       full chip (64 channels) through the flow's synthesis,
#                    then timing at the slow and fast corners, report in
#                    build/syn
#   make unit-ports  unit outputs not driven from a flop, checked against
#                    the port table of syn/constraint.sdc
#   make pnr         layout of each unit in PNR_UNITS, one after the other
#                    or N side by side with -jN, and a verdict for each;
#                    make pnr-unit PNR_UNIT=<unit> lays out one
#   make pnr-phase-spread PNR_UNIT=nbk_channel_array
#                    spread of the four sampling instants of each channel
#                    in a finished layout, with the spread of their clock
#                    arrivals, which pnr-check also reports
#   make gl-sim      synthesized netlist at GL_CHANNELS channels in Icarus:
#                    bootstrap, register access and one hit over the link,
#                    then fine time put in force by a sync and one hit with
#                    fine time, then delta-coded stamps on and eight close
#                    hits that leave partly in pairs, with the three phases
#                    running throughout
#   make gl-sim-rtl  the same test on the RTL
#
# FLOW_HOME names OpenROAD-flow-scripts' flow folder and PDK_ROOT holds
# ihp-sg13g2.

SYN_DIR := $(abspath $(BUILD))/syn
PNR_DIR := $(abspath $(BUILD))/pnr
SYN_CORES ?= 4
PNR_CORES ?= 4
GL_CHANNELS ?= 8
OPENROAD ?= openroad
IVERILOG ?= iverilog
VVP ?= vvp

# Yosys's ABC can hang with a long TMPDIR. The flow's own makefile runs its
# steps one at a time, because under make -jN pnr it took the jobserver and
# stopped on a missing floorplan file.
ORFS = TMPDIR=/tmp $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile

PLATFORM_LIB = $(FLOW_HOME)/platforms/ihp-sg13g2/lib
SRAM_LIB = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_1024x64_c2_bm_bist
SLOW_LIBS = $(PLATFORM_LIB)/sg13g2_stdcell_slow_1p08V_125C.lib $(SRAM_LIB)_slow_1p08V_125C.lib
FAST_LIBS = $(PLATFORM_LIB)/sg13g2_stdcell_fast_1p32V_m40C.lib $(SRAM_LIB)_fast_1p32V_m55C.lib
LEFS = $(FLOW_HOME)/platforms/ihp-sg13g2/lef/sg13g2_tech.lef \
  $(FLOW_HOME)/platforms/ihp-sg13g2/lef/sg13g2_stdcell.lef \
  $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_1P_1024x64_c2_bm_bist.lef

.PHONY: synth unit-ports pnr pnr-unit pnr-check pnr-phase-spread gl-sim flow-tools

flow-tools:
	@if [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "FAILED: FLOW_HOME does not point to OpenROAD-flow-scripts' flow folder"; exit 1; \
	fi
	@if [ ! -d "$(PDK_ROOT)/ihp-sg13g2" ]; then \
	  echo "FAILED: PDK_ROOT has no ihp-sg13g2"; exit 1; \
	fi

RTL_SOURCES := $(wildcard rtl/*.f rtl/*/*.v rtl/include/*.vh)
FLOW_INPUTS := $(RTL_SOURCES) syn/config.mk syn/constraint.sdc syn/synth.tcl syn/abc.script

# Synthesis into $(1) at $(2) channels. A run starts clean because the flow
# does not notice a changed setting.
define flow_synth
	@rm -rf $(1) && mkdir -p $(1)
	@echo "synth: nbk_chip with NUM_CHANNELS=$(2)"
	@start=$$(date +%s); \
	if ! $(ORFS) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(1) NBK_CHANNELS=$(2) \
	    NUM_CORES=$(SYN_CORES) synth > $(1)/flow.log 2>&1; then \
	  tail -n 30 $(1)/flow.log; echo "synth: FAILED, see $(1)/flow.log"; exit 1; \
	fi; \
	echo "synth: flow took $$(( $$(date +%s) - start )) s"
endef

# Synthesis and static timing

SYN_WORK := $(SYN_DIR)/full
SYN_NETLIST := $(SYN_WORK)/results/ihp-sg13g2/nbk_chip/base/1_2_yosys.v

$(SYN_NETLIST): $(FLOW_INPUTS) | flow-tools
	$(call flow_synth,$(SYN_WORK),64)

synth: flow-tools $(SYN_NETLIST)
	@for corner in slow fast; do \
	  libs="$(SLOW_LIBS)"; [ $$corner = fast ] && libs="$(FAST_LIBS)"; \
	  echo "synth: timing at the $$corner corner"; \
	  if ! TIMING_LIBS="$$libs" TIMING_LEFS="$(LEFS)" TIMING_NETLIST=$(SYN_NETLIST) \
	      TIMING_SDC=$(abspath syn/constraint.sdc) TIMING_CORNER=$$corner \
	      TIMING_OUT=$(SYN_DIR)/timing_$$corner.txt \
	      $(OPENROAD) -no_init -no_splash -exit syn/timing.tcl > $(SYN_DIR)/sta_$$corner.log 2>&1; then \
	    tail -n 20 $(SYN_DIR)/sta_$$corner.log; \
	    echo "synth: FAILED in timing, see $(SYN_DIR)/sta_$$corner.log"; exit 1; \
	  fi; \
	done
	@syn/report.sh synth $(SYN_WORK)/reports/ihp-sg13g2/nbk_chip/base/synth_stat.txt \
	  $(SYN_DIR)/timing_slow.txt $(SYN_DIR)/timing_fast.txt > $(SYN_DIR)/report.txt; \
	status=$$?; cat $(SYN_DIR)/report.txt; \
	if [ $$status -ne 0 ]; then echo "synth: FAILED, report incomplete"; exit 1; fi; \
	echo "synth: report in $(SYN_DIR)/report.txt"

# Unit ports
# Every unit output not driven from a flop, and the depth of logic each path
# between units has passed, against the port table of the constraints

UNIT_PORTS_JSON := $(SYN_DIR)/unit_ports.json

unit-ports: flow-tools
	@mkdir -p $(SYN_DIR)
	@if ! UNIT_PORTS_JSON=$(UNIT_PORTS_JSON) UNIT_PORTS_CHANNELS=8 TMPDIR=/tmp \
	    $(YOSYS) -q -c syn/unit_ports.tcl > $(SYN_DIR)/unit_ports.log 2>&1; then \
	  tail -n 20 $(SYN_DIR)/unit_ports.log; echo "unit-ports: FAILED in Yosys"; exit 1; \
	fi
	@$(PYTHON) syn/unit_ports.py $(UNIT_PORTS_JSON) syn/constraint.sdc | tee $(SYN_DIR)/unit_ports.txt; \
	exit $${PIPESTATUS[0]}

# Layout
# The chip is too large to lay out whole, so each unit of nbk_chip is laid
# out alone from the same config and constraints, from its own snapshot of
# rtl/ and syn/ in its work folder, so that units can run side by side and
# edits during a run do not reach it. nbk_hit_buffer carries both SRAM
# macros. The units in PNR_REDUCED (unit:channels) pass 40,000 cells at 64
# channels and are laid out at the channel count given there, the others at
# 64.

PNR_UNITS ?= nbk_config nbk_matcher nbk_channel_array nbk_router nbk_packet_builder nbk_merge \
  nbk_hit_buffer nbk_timing nbk_link_tx nbk_link_rx nbk_error_collect nbk_reset_sync
PNR_REDUCED ?= nbk_channel_array:8 nbk_merge:16 nbk_config:8

# make -jN pnr lays out N units side by side, each on PNR_CORES threads,
# the longest first.
# Each unit leaves its verdict in its work folder, and a unit whose run
# stops before that counts as failed in the summary.
PNR_VERDICTS = $(PNR_UNITS:%=$(PNR_DIR)/%/verdict.txt)

pnr: flow-tools
	@rm -f $(PNR_VERDICTS)
	@$(MAKE) --no-print-directory $(PNR_UNITS:%=pnr-unit-%)
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  verdict=$$(cat $(PNR_DIR)/$$unit/verdict.txt 2>/dev/null); \
	  [ "$$verdict" = passed ] || { verdict=FAILED; status=1; }; \
	  printf 'pnr: %-20s %s\n' $$unit $$verdict; \
	done; \
	exit $$status

.PHONY: $(PNR_UNITS:%=pnr-unit-%)
$(PNR_UNITS:%=pnr-unit-%): pnr-unit-%:
	@if $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$*; then verdict=passed; else verdict=FAILED; fi; \
	mkdir -p $(PNR_DIR)/$* && echo $$verdict > $(PNR_DIR)/$*/verdict.txt

PNR_UNIT ?= nbk_hit_buffer
PNR_UNIT_WORK = $(PNR_DIR)/$(PNR_UNIT)
PNR_UNIT_TREE = $(PNR_UNIT_WORK)/tree
PNR_UNIT_CHANNELS = $(or $(patsubst $(PNR_UNIT):%,%,$(filter $(PNR_UNIT):%,$(PNR_REDUCED))),64)
PNR_RESULTS = $(PNR_UNIT_WORK)/results/ihp-sg13g2/$(PNR_UNIT)/base

pnr-unit: flow-tools
	@rm -rf $(PNR_UNIT_WORK) && mkdir -p $(PNR_UNIT_TREE)
	@cp -r rtl syn $(PNR_UNIT_TREE)/
	@echo "pnr: $(PNR_UNIT) at NUM_CHANNELS=$(PNR_UNIT_CHANNELS), log in $(PNR_UNIT_WORK)/flow.log"
	@start=$$(date +%s); \
	$(ORFS) DESIGN_CONFIG=$(PNR_UNIT_TREE)/syn/config.mk WORK_HOME=$(PNR_UNIT_WORK) \
	  NBK_TOP=$(PNR_UNIT) NBK_CHANNELS=$(PNR_UNIT_CHANNELS) NUM_CORES=$(PNR_CORES) \
	  > $(PNR_UNIT_WORK)/flow.log 2>&1; \
	status=$$?; \
	echo "$(PNR_UNIT) flow_seconds $$(( $$(date +%s) - start ))" > $(PNR_UNIT_WORK)/run.txt; \
	if [ $$status -ne 0 ]; then \
	  tail -n 20 $(PNR_UNIT_WORK)/flow.log; echo "pnr: $(PNR_UNIT) FAILED in the flow"; exit 1; \
	fi
	@$(MAKE) --no-print-directory pnr-check PNR_UNIT=$(PNR_UNIT)

# Routed unit at both corners: every net routed, no router DRC violation,
# min and max delays on every port, no unclocked register or unconstrained
# endpoint, no negative slack, and in the units of PHASE_SPREAD_UNITS the
# spread of each channel's sampling instants within its budget. The layout
# is timed against the snapshot of syn/constraint.sdc that it was made from,
# not the flow's rewritten 6_final.sdc, whose exceptions name the cells that
# matched at the floorplan. PNR_CHECK_SDC=syn/constraint.sdc times a
# finished layout against constraints changed since it ran.
PNR_CHECK_SDC ?= $(PNR_UNIT_TREE)/syn/constraint.sdc
PHASE_SPREAD_UNITS = nbk_channel_array
PHASE_SPREAD_FILES = $(PNR_UNIT_WORK)/phase_spread_slow.txt $(PNR_UNIT_WORK)/phase_spread_fast.txt

# Phase spread of the routed unit at both corners. The script exits with 2
# on a complete report over budget, which report.sh then fails, and with
# anything else on a figure it could not take.
define phase_spread_run
	@rm -f $(PHASE_SPREAD_FILES)
	@status=0; \
	for corner in slow fast; do \
	  libs="$(SLOW_LIBS)"; [ $$corner = fast ] && libs="$(FAST_LIBS)"; \
	  TIMING_LIBS="$$libs" TIMING_DB=$(PNR_RESULTS)/6_final.odb \
	    TIMING_SPEF=$(PNR_RESULTS)/6_final.spef TIMING_SDC=$(abspath $(PNR_CHECK_SDC)) \
	    TIMING_CORNER=$$corner SPREAD_CHANNELS=$(PNR_UNIT_CHANNELS) \
	    SPREAD_OUT=$(PNR_UNIT_WORK)/phase_spread_$$corner.txt \
	    $(OPENROAD) -no_init -no_splash -exit syn/phase_spread.tcl \
	    > $(PNR_UNIT_WORK)/phase_spread_$$corner.log 2>&1; \
	  result=$$?; \
	  if [ $$result -ne 0 ] && [ $$result -ne 2 ]; then \
	    tail -n 20 $(PNR_UNIT_WORK)/phase_spread_$$corner.log; \
	    echo "pnr: $(PNR_UNIT) FAILED in the phase spread, see $(PNR_UNIT_WORK)/phase_spread_$$corner.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
endef

pnr-check:
	@for corner in slow fast; do \
	  libs="$(SLOW_LIBS)"; [ $$corner = fast ] && libs="$(FAST_LIBS)"; \
	  if ! TIMING_LIBS="$$libs" TIMING_DB=$(PNR_RESULTS)/6_final.odb \
	      TIMING_SPEF=$(PNR_RESULTS)/6_final.spef TIMING_SDC=$(abspath $(PNR_CHECK_SDC)) \
	      TIMING_CORNER=$$corner TIMING_OUT=$(PNR_UNIT_WORK)/timing_$$corner.txt \
	      $(OPENROAD) -no_init -no_splash -exit syn/timing.tcl \
	      > $(PNR_UNIT_WORK)/sta_$$corner.log 2>&1; then \
	    tail -n 20 $(PNR_UNIT_WORK)/sta_$$corner.log; \
	    echo "pnr: $(PNR_UNIT) FAILED in timing, see $(PNR_UNIT_WORK)/sta_$$corner.log"; exit 1; \
	  fi; \
	done
ifneq ($(filter $(PNR_UNIT),$(PHASE_SPREAD_UNITS)),)
	$(phase_spread_run)
endif
	@syn/report.sh pnr $(PNR_UNIT_WORK)/logs/ihp-sg13g2/$(PNR_UNIT)/base/5_2_route.log \
	  $(PNR_UNIT_WORK)/timing_slow.txt $(PNR_UNIT_WORK)/timing_fast.txt $(PNR_UNIT_WORK)/run.txt \
	  $(if $(filter $(PNR_UNIT),$(PHASE_SPREAD_UNITS)),$(PHASE_SPREAD_FILES)) \
	  > $(PNR_UNIT_WORK)/report.txt; \
	status=$$?; cat $(PNR_UNIT_WORK)/report.txt; \
	if [ $$status -ne 0 ]; then echo "pnr: $(PNR_UNIT) FAILED"; exit 1; fi; \
	echo "pnr: $(PNR_UNIT) passed"

# The phase spread alone, on a finished layout
pnr-phase-spread:
	@if [ -z "$(filter $(PNR_UNIT),$(PHASE_SPREAD_UNITS))" ]; then \
	  echo "pnr-phase-spread: FAILED, $(PNR_UNIT) has no sampling phases"; exit 1; \
	fi
	@for file in 6_final.odb 6_final.spef; do \
	  if [ ! -s $(PNR_RESULTS)/$$file ]; then \
	    echo "pnr-phase-spread: FAILED, no $(PNR_RESULTS)/$$file"; exit 1; \
	  fi; \
	done
	@echo "pnr-phase-spread: $(PNR_UNIT) with NUM_CHANNELS=$(PNR_UNIT_CHANNELS)"
	$(phase_spread_run)
	@syn/report.sh spread $(PHASE_SPREAD_FILES) > $(PNR_UNIT_WORK)/phase_spread.txt; \
	status=$$?; cat $(PNR_UNIT_WORK)/phase_spread.txt; \
	if [ $$status -ne 0 ]; then echo "pnr-phase-spread: $(PNR_UNIT) FAILED"; exit 1; fi; \
	echo "pnr-phase-spread: $(PNR_UNIT) passed, report in $(PNR_UNIT_WORK)/phase_spread.txt"

# Gate-level simulation
# The same testbench runs on the RTL with gl-sim-rtl, which is quicker to
# debug. Its file lists name files from the top of the tree, so they are
# flattened first because Icarus reads a nested list relative to its parent.

GL_WORK := $(SYN_DIR)/gl
GL_NETLIST := $(GL_WORK)/results/ihp-sg13g2/nbk_chip/base/1_2_yosys.v
GL_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GL_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
GL_TB := syn/gl_sim/nbk_chip_gl_tb.v syn/gl_sim/nbk_gl_link_rx.v syn/gl_sim/nbk_gl_link_tx.v
GL_RTL_WORK := $(SYN_DIR)/gl_rtl
GL_TIMEOUT ?= 3600

.PHONY: gl-sim-rtl

# Run $(1)/sim and pass only on the testbench's pass line
define gl_run
	@start=$$(date +%s); \
	timeout $(GL_TIMEOUT) $(VVP) -n $(1)/sim > $(1)/sim.log 2>&1; status=$$?; \
	tail -n 30 $(1)/sim.log; \
	echo "$(2): simulation took $$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 0 ] && grep -q '^TEST PASSED$$' $(1)/sim.log && ! grep -q 'ERROR' $(1)/sim.log; then \
	  echo "$(2): passed"; \
	else \
	  echo "$(2): FAILED (exit status $$status), see $(1)/sim.log"; exit 1; \
	fi
endef

$(GL_NETLIST): $(FLOW_INPUTS) | flow-tools
	$(call flow_synth,$(GL_WORK),$(GL_CHANNELS))

gl-sim: flow-tools $(GL_NETLIST)
	@if [ ! -s $(GL_NETLIST) ]; then echo "gl-sim: FAILED, the flow left no netlist"; exit 1; fi
	@echo "gl-sim: nbk_chip netlist with NUM_CHANNELS=$(GL_CHANNELS)"
	@if ! $(IVERILOG) -g2012 -gno-specify -DFUNCTIONAL -Isyn/gl_sim -o $(GL_WORK)/sim \
	    -Pnbk_chip_gl_tb.CHANNELS=$(GL_CHANNELS) -s nbk_chip_gl_tb \
	    $(GL_TB) $(GL_NETLIST) \
	    $(GL_CELLS)/sg13g2_stdcell.v $(GL_CELLS)/sg13g2_udp.v \
	    $(GL_SRAM)/RM_IHPSG13_1P_1024x64_c2_bm_bist.v $(GL_SRAM)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	    > $(GL_WORK)/compile.log 2>&1; then \
	  grep -v '^.*sorry: ifnone' $(GL_WORK)/compile.log | tail -n 20; \
	  echo "gl-sim: FAILED to compile, see $(GL_WORK)/compile.log"; exit 1; \
	fi
	$(call gl_run,$(GL_WORK),gl-sim)

gl-sim-rtl:
	@rm -rf $(GL_RTL_WORK) && mkdir -p $(GL_RTL_WORK)
	@echo "gl-sim-rtl: nbk_chip RTL with NUM_CHANNELS=$(GL_CHANNELS)"
	@flatten() { while read -r line; do \
	    case "$$line" in -f*) flatten < $${line#-f }; ;; *) echo "$$line"; ;; esac; \
	  done; }; \
	flatten < rtl/nbk_chip.f > $(GL_RTL_WORK)/files.f
	@if ! $(IVERILOG) -g2012 -DNBK_GL_RTL -Isyn/gl_sim -o $(GL_RTL_WORK)/sim \
	    -Pnbk_chip_gl_tb.CHANNELS=$(GL_CHANNELS) -s nbk_chip_gl_tb \
	    -c $(GL_RTL_WORK)/files.f $(GL_TB) > $(GL_RTL_WORK)/compile.log 2>&1; then \
	  tail -n 20 $(GL_RTL_WORK)/compile.log; \
	  echo "gl-sim-rtl: FAILED to compile, see $(GL_RTL_WORK)/compile.log"; exit 1; \
	fi
	$(call gl_run,$(GL_RTL_WORK),gl-sim-rtl)
