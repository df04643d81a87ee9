# Router and packet builder directed tests

BENCHES += router_design
BENCH_router_design_F := dv/router_design/router_design_tb.f
BENCH_router_design_TOP := nbk_router_design_tb
BENCH_router_design_OPT := -O0

TESTS += router_design_smoke
TEST_router_design_smoke_BENCH := router_design
TEST_router_design_smoke_ARGS := +seed=1 +timeout=400000

BENCHES += router_link
BENCH_router_link_F := dv/router_design/router_link_tb.f
BENCH_router_link_TOP := nbk_router_link_tb
BENCH_router_link_OPT := -O0

TESTS += router_design_failover_link
TEST_router_design_failover_link_BENCH := router_link
TEST_router_design_failover_link_ARGS := +seed=2 +timeout=200000

BENCHES += builder_design
BENCH_builder_design_F := dv/router_design/builder_design_tb.f
BENCH_builder_design_TOP := nbk_builder_design_tb
BENCH_builder_design_OPT := -O0

TESTS += builder_design_smoke
TEST_builder_design_smoke_BENCH := builder_design
TEST_builder_design_smoke_ARGS := +seed=1 +timeout=200000

TESTS += builder_design_limit
TEST_builder_design_limit_BENCH := builder_design
TEST_builder_design_limit_ARGS := +seed=3 +limit +timeout=600000

TESTS += builder_design_pairs
TEST_builder_design_pairs_BENCH := builder_design
TEST_builder_design_pairs_ARGS := +seed=5 +pairs +timeout=600000

TESTS += builder_design_event_counts
TEST_builder_design_event_counts_BENCH := builder_design
TEST_builder_design_event_counts_ARGS := +seed=7 +event_counts +timeout=20000

TESTS += router_design_marker_crc
TEST_router_design_marker_crc_BENCH := router_design
TEST_router_design_marker_crc_ARGS := +seed=11 +test=marker_crc +timeout=100000

TESTS += router_design_marker_abort
TEST_router_design_marker_abort_BENCH := router_design
TEST_router_design_marker_abort_ARGS := +seed=12 +test=marker_abort +timeout=100000

TESTS += router_design_marker_hop_kill
TEST_router_design_marker_hop_kill_BENCH := router_design
TEST_router_design_marker_hop_kill_ARGS := +seed=13 +test=marker_hop_kill +timeout=100000

TESTS += router_design_marker_coalesce
TEST_router_design_marker_coalesce_BENCH := router_design
TEST_router_design_marker_coalesce_ARGS := +seed=14 +test=marker_coalesce +timeout=200000

TESTS += router_design_marker_full
TEST_router_design_marker_full_BENCH := router_design
TEST_router_design_marker_full_ARGS := +seed=15 +test=marker_full +timeout=100000

TESTS += router_design_marker_sop_lost
TEST_router_design_marker_sop_lost_BENCH := router_design
TEST_router_design_marker_sop_lost_ARGS := +seed=16 +test=marker_sop_lost +timeout=100000

TESTS += router_design_marker_lock
TEST_router_design_marker_lock_BENCH := router_design
TEST_router_design_marker_lock_ARGS := +seed=17 +test=marker_lock +timeout=100000

TESTS += router_design_marker_reset
TEST_router_design_marker_reset_BENCH := router_design
TEST_router_design_marker_reset_ARGS := +seed=18 +test=marker_reset +timeout=100000

TESTS += router_design_marker_off
TEST_router_design_marker_off_BENCH := router_design
TEST_router_design_marker_off_ARGS := +seed=19 +test=marker_off +timeout=100000

TESTS += router_design_marker_random
TEST_router_design_marker_random_BENCH := router_design
TEST_router_design_marker_random_ARGS := +seed=20 +test=marker_random +timeout=300000
