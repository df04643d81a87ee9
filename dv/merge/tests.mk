# Time-order merge against channel FIFO models and its ordering rules

BENCHES += merge_tb
BENCH_merge_tb_F := dv/merge/nbk_merge_tb.f
BENCH_merge_tb_TOP := nbk_merge_tb
BENCH_merge_tb_OPT := -O0
BENCH_merge_tb_FLAGS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

TESTS += merge_random
TEST_merge_random_BENCH := merge_tb
TEST_merge_random_ARGS := +seed=21 +test=random +timeout=200000

TESTS += merge_equal_stamps
TEST_merge_equal_stamps_BENCH := merge_tb
TEST_merge_equal_stamps_ARGS := +seed=22 +test=equal_stamps +timeout=100000

TESTS += merge_wrap
TEST_merge_wrap_BENCH := merge_tb
TEST_merge_wrap_ARGS := +seed=23 +test=wrap +timeout=100000

TESTS += merge_backlog
TEST_merge_backlog_BENCH := merge_tb
TEST_merge_backlog_ARGS := +seed=24 +test=backlog +timeout=100000

TESTS += merge_markers
TEST_merge_markers_BENCH := merge_tb
TEST_merge_markers_ARGS := +seed=25 +test=markers +timeout=100000

TESTS += merge_fine
TEST_merge_fine_BENCH := merge_tb
TEST_merge_fine_ARGS := +seed=26 +test=fine +timeout=100000
