# Tile targets: root-port throughput with every chip saturating, 1,800-hit burst.
# The throughput test runs on the 4 x 4 tile at 8 channels a chip, the burst on
# the 2 x 2 tile at 64 channels.

ifdef TILE_TARGETS
TESTS += tile_throughput_target
TEST_tile_throughput_target_BENCH := tile_4x4
TEST_tile_throughput_target_ARGS := +seed=21 +test=tile_throughput +timeout=2000000
TEST_tile_throughput_target_TIMEOUT := 3600

TESTS += tile_burst_target
TEST_tile_burst_target_BENCH := tile_2x2
TEST_tile_burst_target_ARGS := +seed=22 +test=tile_burst +timeout=1500000
TEST_tile_burst_target_TIMEOUT := 3600
endif

.PHONY: throughput-target burst-target

throughput-target:
	@$(MAKE) --no-print-directory test TILE_TARGETS=1 T=tile_throughput_target

burst-target:
	@$(MAKE) --no-print-directory test TILE_TARGETS=1 T=tile_burst_target
