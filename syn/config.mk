# OpenROAD flow configuration for nbk_chip on IHP SG13G2

NBK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Top and channel count
# The chip is synthesized whole at 64 channels. It is laid out unit by unit
# (NBK_TOP), because even at 8 channels it is well past 40,000 cells.
NBK_TOP ?= nbk_chip
NBK_CHANNELS ?= 64

export DESIGN_NAME = $(NBK_TOP)
export DESIGN_NICKNAME = $(NBK_TOP)
export PLATFORM = ihp-sg13g2

# Sources
nbk_expand = $(if $(1),$(foreach entry,$(shell sed -e '/^+/d' -e 's/^-f */@/' $(NBK_ROOT)/$(1)),$(if $(filter @%,$(entry)),$(call nbk_expand,$(patsubst @%,%,$(entry))),$(NBK_ROOT)/$(entry))))

export VERILOG_FILES := $(call nbk_expand,rtl/nbk_chip.f)
export VERILOG_INCLUDE_DIRS = $(NBK_ROOT)/rtl/include
ifneq ($(filter $(NBK_TOP),nbk_chip nbk_channel_array nbk_error_collect nbk_merge nbk_config),)
export VERILOG_TOP_PARAMS = NUM_CHANNELS $(NBK_CHANNELS)
endif
export SDC_FILE = $(NBK_ROOT)/syn/constraint.sdc

# Synthesis
# -noabc leaves mapping to the flow's own ABC run on the Liberty cells, so
# adders keep their Kogge-Stone structure instead of becoming ripple chains.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_SLANG_ARGS = --suppress-warnings $(NBK_ROOT)/rtl/include/nbk_defs.vh

# Both of the flow's ABC scripts end in buffer -c, which gives every net with
# more than ten loads its own buffer tree. That made about half of the cells
# buffers, so mapping goes through syn/synth.tcl with syn/abc.script, which
# maps and sizes without buffering. Buffers are placed later by repair_design.
export SYNTH_SCRIPT = $(NBK_ROOT)/syn/synth.tcl
export NBK_ABC_SCRIPT = $(NBK_ROOT)/syn/abc.script

# Synthesis leaves nets with a hundred loads unbuffered, so the floorplan's
# timing repair chases delays that placement's buffering removes anyway. It
# ran for many minutes on the router, so we skip it.
export REMOVE_ABC_BUFFERS = 1

# Units are synthesized one by one, which keeps every ABC run small and gives
# the cells per unit. Modules under about 1,000 NAND2 equivalents, such as
# counters and small FIFOs, are flattened into their parent.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000

# Hit buffer macros
SRAM_MACRO = RM_IHPSG13_1P_1024x64_c2_bm_bist
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM_MACRO).lef
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM_MACRO).gds
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM_MACRO)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM_MACRO)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM_MACRO)_fast_1p32V_m55C.lib

# Corners
export CORNERS = slow fast

# Floorplan
# The two hit buffer macros sit side by side under the top edge with their
# pins facing down into the logic, so no pin is placed on the top edge.
# Units without macros are sized by utilization, apart from the reset
# synchronizer, whose two flops would give a core far below the 100 um that
# the power ring needs.
ifeq ($(NBK_TOP),nbk_chip)
export DIE_AREA = 0 0 1760 900
export CORE_AREA = 20 20 1740 880
export NBK_SRAM_Y = 521.64
else ifeq ($(NBK_TOP),nbk_hit_buffer)
export DIE_AREA = 0 0 1760 600
export CORE_AREA = 20 20 1740 580
export NBK_SRAM_Y = 226.8
else ifeq ($(NBK_TOP),nbk_reset_sync)
export DIE_AREA = 0 0 140 140
export CORE_AREA = 20 20 120 120
else
export CORE_UTILIZATION = 35
export CORE_MARGIN = 20
endif
export MACRO_PLACEMENT_TCL = $(NBK_ROOT)/syn/macro_place.tcl
export MACRO_PLACE_HALO = 20 20
export PLACE_PINS_ARGS = -exclude top:*
export PDN_TCL = $(NBK_ROOT)/syn/pdn.tcl

# Place and route
export PLACE_DENSITY ?= 0.55
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.1
export TNS_END_PERCENT = 100
export USE_FILL = 1

# Decap cells break the kit's rule M1.b, so only plain fill cells are used
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Large logic units
# With the settings above, the global router left 97 % of nbk_timing's wire
# on Metal2 and Metal3 without overflow, and detailed routing started from
# 9,107 violations, mostly Metal2 spacing and shorts near cell pins, with its
# 1,330 ports at the minimum pitch on three edges. Pins on all four edges,
# half of each layer held back in global routing and a lower placement
# density brought that down to 5,853 and let it converge. The other large
# units without macros get the same settings.
NBK_LARGE_UNITS = nbk_timing nbk_matcher nbk_merge nbk_config nbk_channel_array nbk_router
ifneq ($(filter $(NBK_TOP),$(NBK_LARGE_UNITS)),)
export PLACE_PINS_ARGS =
export FASTROUTE_TCL =
export ROUTING_LAYER_ADJUSTMENT = 0.5
export PLACE_DENSITY = 0.48
endif

# Units with many ports
# The router, the matcher and the configuration unit did not finish detailed
# routing at the settings above, with most violations at the pins. They get a
# larger core, a lower placement density and pins on both layer pairs, so that
# the pin rows are spread and reachable from above.
NBK_PORT_HEAVY_UNITS = nbk_router nbk_matcher nbk_config
ifneq ($(filter $(NBK_TOP),$(NBK_PORT_HEAVY_UNITS)),)
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.38
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
endif

# The configuration unit with its fine-time status registers ended global
# routing with 23 overflowing edges, mostly on Metal3 and Metal5, while half
# of each layer was held back. It holds back 40 % instead.
ifeq ($(NBK_TOP),nbk_config)
export ROUTING_LAYER_ADJUSTMENT = 0.4
endif

# The matcher with fine time and the router with loss markers each ended
# detailed routing with one Metal1 spacing violation at a cell pin that 30 to
# 50 iterations did not clear, so detailed placement keeps one site free on
# each side of every cell.
ifneq ($(filter $(NBK_TOP),nbk_matcher nbk_router),)
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif

# Phase clocks
# CTS balances each clock tree on its own, so the small phase trees would
# reach the sampling flops about 0.85 ns before the tree of clk. A buffer
# chain at each phase pin makes up the difference after CTS.
ifneq ($(filter $(NBK_TOP),nbk_chip nbk_channel_array),)
export POST_CTS_TCL = $(NBK_ROOT)/syn/phase_balance.tcl
endif

# Units whose flops drive their ports straight
# Flops of the merge drive m_rec_data and low_water_epoch straight to the
# ports, those of the channel array fine_event, run_saturated_event and
# m_head_data, and those of the timing unit's sync filter m_sync_age. Their
# routed layouts ended 0.015, 0.006 and 0.007 ns short of the hold budget at
# the fast corner with the common margin, so hold repair aims higher in them.
ifneq ($(filter $(NBK_TOP),nbk_merge nbk_channel_array nbk_timing),)
export HOLD_SLACK_MARGIN = 0.35
endif
