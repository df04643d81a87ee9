# Tile tests: chips joined by link models, one controller, one reference model

BENCHES += tile_link_bfm
BENCH_tile_link_bfm_F := dv/tile/link_bfm.f
BENCH_tile_link_bfm_TOP := nbk_link_bfm_tb
BENCH_tile_link_bfm_FLAGS := -Wno-WIDTH

TESTS += tile_link_bfm
TEST_tile_link_bfm_BENCH := tile_link_bfm
TEST_tile_link_bfm_ARGS := +seed=1 +timeout=400000

# The chip is a hierarchical block (tile_hier.vlt): Verilator builds it once
# for each NUM_CHANNELS as a library, with the unit checkers of
# chip_checkers.f bound inside, and every tile position instantiates that
# library. The testbench cannot reach into such a block by a hierarchical
# reference. Verilator 5.052 looks a block with parameters up in its final
# run only when it is given a parameter file, so we give it an empty one.
# Without it the final run compiled the chip flat a second time, which is why
# an earlier hierarchical build took longer than the flat one. The C++ is
# built file by file at -O1, except the test tasks (tile_build.mk).
#
# Every task of the testbench is marked no_inline_task. Verilator otherwise
# inlines a task at every call, and the test process became one 40 MB C++
# function that took about five minutes to compile on its own. Verilator
# warns (IMPURE) that such a task uses the bench's variables, which it cannot
# order against static logic. We waive it, because the tasks are called only
# from initial processes, which wait on events and delays. Built for
# coverage, tile_bootstrap_regs, tile_align, tile_route_change,
# tile_modes_combined and tile_resets_link gave the same logs and the same
# coverage counts both ways.
#
# Benches built for coverage are hierarchical too. Verilator's own main
# writes the coverage after the final processes, and the final step of a
# chip library deletes the chip's model and with it the counters that the
# write reads, so the simulator crashed there. Our main writes the coverage
# first.
TILE_FLAGS := -Wno-WIDTH -Wno-IMPURE --hierarchical dv/tile/tile_hier.vlt \
  --hierarchical-params-file dv/tile/tile_hier_params.sv --output-groups 0
TILE_MAIN := dv/tile/nbk_tile_main.cpp

# Alignment needs no more than eight channels a chip. The register tests
# select pins of channels 8 to 63, but they never run on these benches
TILE_REDUCED_FLAGS := -Wno-SELRANGE

# A tile bench: name, then its size and channel flags
define TILE_BENCH
BENCHES += $(1)
BENCH_$(1)_F := dv/tile/tile.f
BENCH_$(1)_TOP := nbk_tile_tb
BENCH_$(1)_FLAGS := $(TILE_FLAGS) $(2)
BENCH_$(1)_OPT := -O1
BENCH_$(1)_MK := dv/tile/tile_build.mk
BENCH_$(1)_MAIN := $(TILE_MAIN)
endef

# Most tile tests run on the 2 x 2 tile with 8 channels a chip, because their
# subject does not depend on the channel count and a small chip simulates
# much faster. Tests of the channel side at full width (the merge,
# cross-trigger fan-out, a full hit buffer, channel counters) run on a single
# 64-channel chip. The 2 x 2 tile of 64-channel chips is kept for the burst
# target, tile_route_change and tile_failover. At 8 channels the route
# change's phase without hold found the old line idle at both moves. The
# failover test failed at 8 channels under the earlier route change order,
# where its releasing write ran twice, and has not been moved since.
$(eval $(call TILE_BENCH,tile_2x2,-GROWS=2 -GCOLS=2))
$(eval $(call TILE_BENCH,tile_2x2_8,-GROWS=2 -GCOLS=2 -GNCH=8 $(TILE_REDUCED_FLAGS)))
$(eval $(call TILE_BENCH,tile_1x1,-GROWS=1 -GCOLS=1))

# Same chip library as the bench named, taken from the compiler cache
BENCH_tile_2x2_AFTER := tile_1x1

TESTS += tile_bootstrap_regs
TEST_tile_bootstrap_regs_BENCH := tile_1x1
TEST_tile_bootstrap_regs_ARGS := +seed=1 +test=tile_bootstrap_regs +timeout=3000000

TESTS += tile_align
TEST_tile_align_BENCH := tile_2x2_8
TEST_tile_align_ARGS := +seed=2 +test=tile_align +draws=5 +timeout=2000000

TESTS += tile_stream
TEST_tile_stream_BENCH := tile_2x2_8
TEST_tile_stream_ARGS := +seed=3 +test=tile_stream +timeout=1000000

TESTS += tile_triggered
TEST_tile_triggered_BENCH := tile_2x2_8
TEST_tile_triggered_ARGS := +seed=4 +test=tile_triggered +timeout=1000000

TESTS += tile_backpressure
TEST_tile_backpressure_BENCH := tile_2x2_8
TEST_tile_backpressure_ARGS := +seed=5 +test=tile_backpressure +timeout=1000000

TESTS += tile_bitflips
TEST_tile_bitflips_BENCH := tile_2x2_8
TEST_tile_bitflips_ARGS := +seed=6 +test=tile_bitflips +timeout=1000000

TESTS += tile_chip_reset
TEST_tile_chip_reset_BENCH := tile_2x2_8
TEST_tile_chip_reset_ARGS := +seed=7 +test=tile_chip_reset +timeout=1000000

TESTS += tile_link_reset
TEST_tile_link_reset_BENCH := tile_2x2_8
TEST_tile_link_reset_ARGS := +seed=8 +test=tile_link_reset +timeout=1000000

# Alignment target: 50 draws on a 4x4 tile and on a 2x10 tile
$(eval $(call TILE_BENCH,tile_4x4,-GROWS=4 -GCOLS=4 -GNCH=8 $(TILE_REDUCED_FLAGS)))
$(eval $(call TILE_BENCH,tile_2x10,-GROWS=2 -GCOLS=10 -GNCH=8 $(TILE_REDUCED_FLAGS)))
BENCH_tile_4x4_AFTER := tile_2x2_8
BENCH_tile_2x10_AFTER := tile_4x4

# Two draws on the 4 x 4 tile in every run, the bootstrap delays and one set
# of new delays and phases with its probe. A further draw only repeats the
# second with other values, which the 50-draw target runs do. The 2 x 10 tile
# and the target runs are registered only with TILE_TARGETS=1 and run by
# align-target
TESTS += tile_align_4x4
TEST_tile_align_4x4_BENCH := tile_4x4
TEST_tile_align_4x4_ARGS := +seed=11 +test=tile_align +draws=2 +hops=6 +timeout=2000000
TEST_tile_align_4x4_TIMEOUT := 900

ifdef TILE_TARGETS
TESTS += tile_align_2x10
TEST_tile_align_2x10_BENCH := tile_2x10
TEST_tile_align_2x10_ARGS := +seed=12 +test=tile_align +draws=3 +hops=10 +timeout=2000000
TEST_tile_align_2x10_TIMEOUT := 1200

# Each tile's 50 draws run as five runs of ten, each with its own seed, so
# they can take five cores: tile, part, seed, hops of the deepest chip
define ALIGN_PART
TESTS += tile_align_$(1)_target_$(2)
TEST_tile_align_$(1)_target_$(2)_BENCH := tile_$(1)
TEST_tile_align_$(1)_target_$(2)_ARGS := +seed=$(3) +test=tile_align +draws=10 +hops=$(4) +timeout=3000000
TEST_tile_align_$(1)_target_$(2)_TIMEOUT := 7200
endef
$(eval $(call ALIGN_PART,4x4,1,11,6))
$(eval $(call ALIGN_PART,4x4,2,41,6))
$(eval $(call ALIGN_PART,4x4,3,42,6))
$(eval $(call ALIGN_PART,4x4,4,43,6))
$(eval $(call ALIGN_PART,4x4,5,44,6))
$(eval $(call ALIGN_PART,2x10,1,12,10))
$(eval $(call ALIGN_PART,2x10,2,13,10))
$(eval $(call ALIGN_PART,2x10,3,14,10))
$(eval $(call ALIGN_PART,2x10,4,15,10))
$(eval $(call ALIGN_PART,2x10,5,16,10))
endif

# Both 50-draw runs to the end, then the figures of each tile from its log.
# A run without its summary line fails.
ALIGN_TARGET_TESTS := $(foreach tile,4x4 2x10,$(foreach part,1 2 3 4 5,tile_align_$(tile)_target_$(part)))

.PHONY: align-target
align-target:
	@status=0; \
	$(MAKE) --no-print-directory test TILE_TARGETS=1 T="$(ALIGN_TARGET_TESTS)" || status=1; \
	for name in $(ALIGN_TARGET_TESTS); do \
	  line=$$(grep -h '^alignment: ' $(TEST_DIR)/$$name.log 2>/dev/null | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "align-target: $$name FAILED, no alignment summary in $(TEST_DIR)/$$name.log"; status=1; \
	  else \
	    echo "align-target: $$name: $${line#alignment: }"; \
	    case "$$line" in *", 0 chips off, worst error 0 ticks,"*) ;; *) status=1 ;; esac; \
	  fi; \
	done; \
	exit $$status

# Design review cases: pending hits across two quick syncs, delay steps around a probe
TESTS += tile_sync_pending
TEST_tile_sync_pending_BENCH := tile_2x2_8
TEST_tile_sync_pending_ARGS := +seed=9 +test=tile_sync_pending +timeout=1000000

TESTS += tile_probe_step
TEST_tile_probe_step_BENCH := tile_2x2_8
TEST_tile_probe_step_ARGS := +seed=10 +test=tile_probe_step +timeout=1000000
