# Packet builder unit tests against the bench's own model

BENCHES += builder_tb
BENCH_builder_tb_F := dv/builder/builder.f
BENCH_builder_tb_TOP := nbk_builder_tb
BENCH_builder_tb_OPT := -O0
BENCH_builder_tb_FLAGS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

TESTS += builder_example
TEST_builder_example_BENCH := builder_tb
TEST_builder_example_ARGS := +seed=101 +test=example +timeout=100000

TESTS += builder_deltas
TEST_builder_deltas_BENCH := builder_tb
TEST_builder_deltas_ARGS := +seed=102 +test=deltas +timeout=200000

TESTS += builder_sample_index
TEST_builder_sample_index_BENCH := builder_tb
TEST_builder_sample_index_ARGS := +seed=103 +test=sample_index +timeout=200000

TESTS += builder_time_wrap
TEST_builder_time_wrap_BENCH := builder_tb
TEST_builder_time_wrap_ARGS := +seed=114 +test=time_wrap +timeout=100000

TESTS += builder_held
TEST_builder_held_BENCH := builder_tb
TEST_builder_held_ARGS := +seed=104 +test=held +timeout=200000

TESTS += builder_bound
TEST_builder_bound_BENCH := builder_tb
TEST_builder_bound_ARGS := +seed=105 +test=bound +timeout=200000

TESTS += builder_cuts
TEST_builder_cuts_BENCH := builder_tb
TEST_builder_cuts_ARGS := +seed=106 +test=cuts +timeout=300000

TESTS += builder_fine
TEST_builder_fine_BENCH := builder_tb
TEST_builder_fine_ARGS := +seed=107 +test=fine +timeout=300000

TESTS += builder_mode
TEST_builder_mode_BENCH := builder_tb
TEST_builder_mode_ARGS := +seed=108 +test=mode +timeout=300000

TESTS += builder_backpressure
TEST_builder_backpressure_BENCH := builder_tb
TEST_builder_backpressure_ARGS := +seed=109 +test=backpressure +timeout=400000

TESTS += builder_reports
TEST_builder_reports_BENCH := builder_tb
TEST_builder_reports_ARGS := +seed=110 +test=reports +timeout=400000

TESTS += builder_release1
TEST_builder_release1_BENCH := builder_tb
TEST_builder_release1_ARGS := +seed=111 +test=release1 +timeout=400000

TESTS += builder_random
TEST_builder_random_BENCH := builder_tb
TEST_builder_random_ARGS := +seed=112 +test=random +timeout=400000

TESTS += builder_random_2
TEST_builder_random_2_BENCH := builder_tb
TEST_builder_random_2_ARGS := +seed=113 +test=random +timeout=400000

TESTS += builder_random_modes
TEST_builder_random_modes_BENCH := builder_tb
TEST_builder_random_modes_ARGS := +seed=115 +test=random +mode_writes +timeout=400000
