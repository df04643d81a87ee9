# Time-order merge against channel FIFO models and its ordering rules

# The tests run on the formal tests' bench, which is this testbench with the
# proofs' order and release properties bound in, so it is built once
MERGE_BENCH := formal_props_merge_tb

TESTS += merge_random
TEST_merge_random_BENCH := $(MERGE_BENCH)
TEST_merge_random_ARGS := +seed=21 +test=random +timeout=200000

TESTS += merge_equal_stamps
TEST_merge_equal_stamps_BENCH := $(MERGE_BENCH)
TEST_merge_equal_stamps_ARGS := +seed=22 +test=equal_stamps +timeout=100000

TESTS += merge_wrap
TEST_merge_wrap_BENCH := $(MERGE_BENCH)
TEST_merge_wrap_ARGS := +seed=23 +test=wrap +timeout=100000

TESTS += merge_backlog
TEST_merge_backlog_BENCH := $(MERGE_BENCH)
TEST_merge_backlog_ARGS := +seed=24 +test=backlog +timeout=100000

TESTS += merge_markers
TEST_merge_markers_BENCH := $(MERGE_BENCH)
TEST_merge_markers_ARGS := +seed=25 +test=markers +timeout=100000

TESTS += merge_fine
TEST_merge_fine_BENCH := $(MERGE_BENCH)
TEST_merge_fine_ARGS := +seed=26 +test=fine +timeout=100000
