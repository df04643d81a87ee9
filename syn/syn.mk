# Synthesis, layout and gate-level targets on IHP SG13G2
#
#   make synth    full chip (64 channels) through the flow's synthesis, then
#                 timing at the slow and fast corners, report in build/syn
#   make pnr      layout of each unit in PNR_UNITS from a snapshot of rtl/
#                 and syn/ in build/pnr, so edits during a run do not reach it
#   make gl-sim   synthesized netlist at GL_CHANNELS channels in Icarus
#
# FLOW_HOME names OpenROAD-flow-scripts' flow folder and PDK_ROOT holds
# ihp-sg13g2.

SYN_DIR := $(abspath $(BUILD))/syn
PNR_DIR := $(abspath $(BUILD))/pnr
SYN_CORES ?= 4
PNR_CORES ?= 4
PNR_CHANNELS ?= 8
GL_CHANNELS ?= 8
OPENROAD ?= openroad
IVERILOG ?= iverilog
VVP ?= vvp

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile

PLATFORM_LIB = $(FLOW_HOME)/platforms/ihp-sg13g2/lib
SRAM_LIB = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_1P_1024x64_c2_bm_bist
SLOW_LIBS = $(PLATFORM_LIB)/sg13g2_stdcell_slow_1p08V_125C.lib $(SRAM_LIB)_slow_1p08V_125C.lib
FAST_LIBS = $(PLATFORM_LIB)/sg13g2_stdcell_fast_1p32V_m40C.lib $(SRAM_LIB)_fast_1p32V_m55C.lib
LEFS = $(FLOW_HOME)/platforms/ihp-sg13g2/lef/sg13g2_tech.lef \
  $(FLOW_HOME)/platforms/ihp-sg13g2/lef/sg13g2_stdcell.lef \
  $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_1P_1024x64_c2_bm_bist.lef

.PHONY: synth pnr pnr-check gl-sim flow-tools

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

# Layout
# The chip is too large to lay out whole, so each unit of nbk_chip is laid
# out alone from the same config and constraints. nbk_hit_buffer carries both
# SRAM macros. Units that take NUM_CHANNELS get PNR_CHANNELS.

PNR_UNITS ?= nbk_hit_buffer nbk_channel_array nbk_merge nbk_matcher nbk_packet_builder \
  nbk_router nbk_link_rx nbk_link_tx nbk_timing nbk_error_collect nbk_config
PNR_TREE := $(PNR_DIR)/tree

pnr: flow-tools
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_TREE)
	@cp -r rtl syn $(PNR_TREE)/
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  work=$(PNR_DIR)/$$unit; mkdir -p $$work; \
	  echo "pnr: $$unit, log in $$work/flow.log"; \
	  if ! $(ORFS) DESIGN_CONFIG=$(PNR_TREE)/syn/config.mk WORK_HOME=$$work NBK_TOP=$$unit \
	      NBK_CHANNELS=$(PNR_CHANNELS) NUM_CORES=$(PNR_CORES) > $$work/flow.log 2>&1; then \
	    tail -n 20 $$work/flow.log; echo "pnr: $$unit FAILED in the flow"; status=1; continue; \
	  fi; \
	  $(MAKE) --no-print-directory pnr-check PNR_UNIT=$$unit || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "pnr: FAILED"; fi; \
	exit $$status

# Routed unit at both corners: every net routed, no router DRC violation,
# no negative slack
PNR_UNIT ?= nbk_hit_buffer
PNR_UNIT_WORK = $(PNR_DIR)/$(PNR_UNIT)
PNR_RESULTS = $(PNR_UNIT_WORK)/results/ihp-sg13g2/$(PNR_UNIT)/base

pnr-check:
	@for corner in slow fast; do \
	  libs="$(SLOW_LIBS)"; [ $$corner = fast ] && libs="$(FAST_LIBS)"; \
	  if ! TIMING_LIBS="$$libs" TIMING_DB=$(PNR_RESULTS)/6_final.odb \
	      TIMING_SPEF=$(PNR_RESULTS)/6_final.spef TIMING_SDC=$(PNR_RESULTS)/6_final.sdc \
	      TIMING_CORNER=$$corner TIMING_OUT=$(PNR_UNIT_WORK)/timing_$$corner.txt \
	      $(OPENROAD) -no_init -no_splash -exit syn/timing.tcl \
	      > $(PNR_UNIT_WORK)/sta_$$corner.log 2>&1; then \
	    tail -n 20 $(PNR_UNIT_WORK)/sta_$$corner.log; \
	    echo "pnr: $(PNR_UNIT) FAILED in timing, see $(PNR_UNIT_WORK)/sta_$$corner.log"; exit 1; \
	  fi; \
	done
	@syn/report.sh pnr $(PNR_UNIT_WORK)/logs/ihp-sg13g2/$(PNR_UNIT)/base/5_2_route.log \
	  $(PNR_UNIT_WORK)/timing_slow.txt $(PNR_UNIT_WORK)/timing_fast.txt \
	  > $(PNR_UNIT_WORK)/report.txt; \
	status=$$?; cat $(PNR_UNIT_WORK)/report.txt; \
	if [ $$status -ne 0 ]; then echo "pnr: $(PNR_UNIT) FAILED"; exit 1; fi; \
	echo "pnr: $(PNR_UNIT) passed"

# Gate-level simulation

GL_WORK := $(SYN_DIR)/gl
GL_NETLIST := $(GL_WORK)/results/ihp-sg13g2/nbk_chip/base/1_2_yosys.v
GL_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GL_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

$(GL_NETLIST): $(FLOW_INPUTS) | flow-tools
	$(call flow_synth,$(GL_WORK),$(GL_CHANNELS))

gl-sim: flow-tools $(GL_NETLIST)
	@echo "gl-sim: nbk_chip netlist with NUM_CHANNELS=$(GL_CHANNELS)"
	@if ! $(IVERILOG) -g2012 -gno-specify -DFUNCTIONAL -o $(GL_WORK)/sim \
	    -Pnbk_chip_gl_tb.CHANNELS=$(GL_CHANNELS) -s nbk_chip_gl_tb \
	    syn/gl_sim/nbk_chip_gl_tb.v $(GL_NETLIST) \
	    $(GL_CELLS)/sg13g2_stdcell.v $(GL_CELLS)/sg13g2_udp.v \
	    $(GL_SRAM)/RM_IHPSG13_1P_1024x64_c2_bm_bist.v $(GL_SRAM)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	    > $(GL_WORK)/compile.log 2>&1; then \
	  grep -v '^.*sorry: ifnone' $(GL_WORK)/compile.log | tail -n 20; \
	  echo "gl-sim: FAILED to compile, see $(GL_WORK)/compile.log"; exit 1; \
	fi
	@$(VVP) -n $(GL_WORK)/sim > $(GL_WORK)/sim.log 2>&1; \
	tail -n 8 $(GL_WORK)/sim.log; \
	if grep -q '^TEST PASSED' $(GL_WORK)/sim.log && ! grep -q 'ERROR' $(GL_WORK)/sim.log; then \
	  echo "gl-sim: passed"; \
	else \
	  echo "gl-sim: FAILED, see $(GL_WORK)/sim.log"; exit 1; \
	fi
