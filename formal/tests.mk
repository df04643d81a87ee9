# The order and exactly-once properties of the formal proofs, as concurrent
# assertions bound into the merge and matcher benches

BENCHES += formal_props_merge_tb
BENCH_formal_props_merge_tb_F := formal/merge_props_tb.f
BENCH_formal_props_merge_tb_TOP := nbk_merge_tb
BENCH_formal_props_merge_tb_OPT := -O0
BENCH_formal_props_merge_tb_FLAGS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

TESTS += formal_props_merge_random
TEST_formal_props_merge_random_BENCH := formal_props_merge_tb
TEST_formal_props_merge_random_ARGS := +seed=31 +test=random +timeout=200000

TESTS += formal_props_merge_equal_stamps
TEST_formal_props_merge_equal_stamps_BENCH := formal_props_merge_tb
TEST_formal_props_merge_equal_stamps_ARGS := +seed=32 +test=equal_stamps +timeout=100000

TESTS += formal_props_merge_markers
TEST_formal_props_merge_markers_BENCH := formal_props_merge_tb
TEST_formal_props_merge_markers_ARGS := +seed=33 +test=markers +timeout=100000

BENCHES += formal_props_matcher_tb
BENCH_formal_props_matcher_tb_F := formal/matcher_props_tb.f
BENCH_formal_props_matcher_tb_TOP := nbk_matcher_tb
BENCH_formal_props_matcher_tb_OPT := -O0
BENCH_formal_props_matcher_tb_FLAGS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

TESTS += formal_props_matcher_random
TEST_formal_props_matcher_random_BENCH := formal_props_matcher_tb
TEST_formal_props_matcher_random_ARGS := +seed=36 +test=random +timeout=600000

TESTS += formal_props_matcher_held
TEST_formal_props_matcher_held_BENCH := formal_props_matcher_tb
TEST_formal_props_matcher_held_ARGS := +seed=34 +test=held +timeout=200000

TESTS += formal_props_matcher_sync
TEST_formal_props_matcher_sync_BENCH := formal_props_matcher_tb
TEST_formal_props_matcher_sync_ARGS := +seed=37 +test=sync +timeout=200000

BENCHES += formal_props_router_tb
BENCH_formal_props_router_tb_F := formal/router_props_tb.f
BENCH_formal_props_router_tb_TOP := nbk_router_props_tb
BENCH_formal_props_router_tb_OPT := -O0

TESTS += formal_props_router_random
TEST_formal_props_router_random_BENCH := formal_props_router_tb
TEST_formal_props_router_random_ARGS := +seed=41 +cycles=20000 +timeout=100000

TESTS += formal_props_router_backlog
TEST_formal_props_router_backlog_BENCH := formal_props_router_tb
TEST_formal_props_router_backlog_ARGS := +seed=42 +cycles=40000 +timeout=100000
