# Tile targets: root-port throughput with every chip saturating, with delta-coded
# stamps off and on, and the 1,800-hit burst.
# The throughput test runs on the 4 x 4 tile at 8 channels a chip, the burst on
# the 2 x 2 tile at 64 channels, into the root chip and into the deepest chip,
# each on ten seeds. A seed draws its own edge offsets and conversion times.

BURST_SEEDS := 22 23 24 25 26 27 28 29 30 31
BURST_PLACES := root deepest
BURST_TARGET_TESTS := $(foreach seed,$(BURST_SEEDS),$(foreach place,$(BURST_PLACES),tile_burst_$(place)_$(seed)))

ifdef TILE_TARGETS
TESTS += tile_throughput_target
TEST_tile_throughput_target_BENCH := tile_4x4
TEST_tile_throughput_target_ARGS := +seed=21 +test=tile_throughput +timeout=4000000
TEST_tile_throughput_target_TIMEOUT := 7200

# The same run with MODE.delta on, for the records per hit packet at the root
TESTS += tile_throughput_delta_target
TEST_tile_throughput_delta_target_BENCH := tile_4x4
TEST_tile_throughput_delta_target_ARGS := +seed=21 +test=tile_throughput +delta=1 +timeout=4000000
TEST_tile_throughput_delta_target_TIMEOUT := 7200

define BURST_TARGET
TESTS += tile_burst_$(1)_$(2)
TEST_tile_burst_$(1)_$(2)_BENCH := tile_2x2
TEST_tile_burst_$(1)_$(2)_ARGS := +seed=$(2) +test=tile_burst +burst_place=$(1) +timeout=1500000
TEST_tile_burst_$(1)_$(2)_TIMEOUT := 7200
endef
$(foreach place,$(BURST_PLACES),$(foreach seed,$(BURST_SEEDS),$(eval $(call BURST_TARGET,$(place),$(seed)))))
endif

.PHONY: throughput-target burst-target

throughput-target:
	@$(MAKE) --no-print-directory test TILE_TARGETS=1 T="tile_throughput_target tile_throughput_delta_target"

burst-target:
	@$(MAKE) --no-print-directory test TILE_TARGETS=1 T="$(BURST_TARGET_TESTS)"
