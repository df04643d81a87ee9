# Tile tests of route change, failover, held commands, relock, stale delay, long routes and the hop limit

TESTS += tile_route_change
TEST_tile_route_change_BENCH := tile_2x2
TEST_tile_route_change_ARGS := +seed=31 +test=tile_route_change +timeout=3000000
TEST_tile_route_change_TIMEOUT := 1800

TESTS += tile_failover
TEST_tile_failover_BENCH := tile_2x2
TEST_tile_failover_ARGS := +seed=32 +test=tile_failover +timeout=3000000
TEST_tile_failover_TIMEOUT := 1800

TESTS += tile_trig_route
TEST_tile_trig_route_BENCH := tile_2x2_8
TEST_tile_trig_route_ARGS := +seed=33 +test=tile_trig_route +timeout=3000000
TEST_tile_trig_route_TIMEOUT := 1800

TESTS += tile_repick_relock
TEST_tile_repick_relock_BENCH := tile_2x2_8
TEST_tile_repick_relock_ARGS := +seed=34 +test=tile_repick_relock +timeout=3000000
TEST_tile_repick_relock_TIMEOUT := 1800

TESTS += tile_hop_loop
TEST_tile_hop_loop_BENCH := tile_2x2_8
TEST_tile_hop_loop_ARGS := +seed=35 +test=tile_hop_loop +timeout=3000000
TEST_tile_hop_loop_TIMEOUT := 1800

TESTS += tile_route_hold_commands
TEST_tile_route_hold_commands_BENCH := tile_2x2_8
TEST_tile_route_hold_commands_ARGS := +seed=40 +test=tile_route_hold_commands +timeout=3000000
TEST_tile_route_hold_commands_TIMEOUT := 1800

TESTS += tile_route_stale_probe
TEST_tile_route_stale_probe_BENCH := tile_2x2_8
TEST_tile_route_stale_probe_ARGS := +seed=41 +test=tile_route_stale_probe +timeout=3000000
TEST_tile_route_stale_probe_TIMEOUT := 1800

# The 4 x 4 and 2 x 10 runs take several minutes each
ifdef TILE_TARGETS
TESTS += tile_route_change_4x4
TEST_tile_route_change_4x4_BENCH := tile_4x4
TEST_tile_route_change_4x4_ARGS := +seed=36 +test=tile_route_change +timeout=20000000
TEST_tile_route_change_4x4_TIMEOUT := 3600

TESTS += tile_failover_4x4
TEST_tile_failover_4x4_BENCH := tile_4x4
TEST_tile_failover_4x4_ARGS := +seed=37 +test=tile_failover +timeout=20000000
TEST_tile_failover_4x4_TIMEOUT := 3600

TESTS += tile_repick_relock_4x4
TEST_tile_repick_relock_4x4_BENCH := tile_4x4
TEST_tile_repick_relock_4x4_ARGS := +seed=38 +test=tile_repick_relock +timeout=20000000
TEST_tile_repick_relock_4x4_TIMEOUT := 3600

TESTS += tile_long_route
TEST_tile_long_route_BENCH := tile_2x10
TEST_tile_long_route_ARGS := +seed=39 +test=tile_long_route +timeout=40000000 +progress=100000
TEST_tile_long_route_TIMEOUT := 7200
endif

.PHONY: route-target

route-target:
	@$(MAKE) --no-print-directory test TILE_TARGETS=1 T="tile_route_change_4x4 tile_failover_4x4 tile_repick_relock_4x4 tile_long_route"
