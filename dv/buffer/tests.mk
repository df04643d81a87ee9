# Hit buffer overflow against a model of the buffer run and of the places of
# dropped sync markers

BENCHES += buffer_tb
BENCH_buffer_tb_F := dv/buffer/nbk_buffer_tb.f
BENCH_buffer_tb_TOP := nbk_buffer_tb
BENCH_buffer_tb_OPT := -O0

TESTS += buffer_fold_run
TEST_buffer_fold_run_BENCH := buffer_tb
TEST_buffer_fold_run_ARGS := +seed=21 +timeout=200000

TESTS += buffer_epoch_above
TEST_buffer_epoch_above_BENCH := buffer_tb
TEST_buffer_epoch_above_ARGS := +seed=22 +test=epoch_above +timeout=200000

TESTS += buffer_epoch_below
TEST_buffer_epoch_below_BENCH := buffer_tb
TEST_buffer_epoch_below_ARGS := +seed=23 +test=epoch_below +timeout=200000

TESTS += buffer_epoch_channel_run
TEST_buffer_epoch_channel_run_BENCH := buffer_tb
TEST_buffer_epoch_channel_run_ARGS := +seed=24 +test=epoch_channel_run +timeout=200000

TESTS += buffer_marker_keeps_run
TEST_buffer_marker_keeps_run_BENCH := buffer_tb
TEST_buffer_marker_keeps_run_ARGS := +seed=25 +test=marker_keeps_run +timeout=200000

TESTS += buffer_epoch_wrap
TEST_buffer_epoch_wrap_BENCH := buffer_tb
TEST_buffer_epoch_wrap_ARGS := +seed=33 +test=epoch_wrap +timeout=200000

TESTS += buffer_lost_run
TEST_buffer_lost_run_BENCH := buffer_tb
TEST_buffer_lost_run_ARGS := +seed=26 +test=lost_run +timeout=200000

TESTS += buffer_lost_last
TEST_buffer_lost_last_BENCH := buffer_tb
TEST_buffer_lost_last_ARGS := +seed=27 +test=lost_last +timeout=200000

TESTS += buffer_lost_counts
TEST_buffer_lost_counts_BENCH := buffer_tb
TEST_buffer_lost_counts_ARGS := +seed=28 +test=lost_counts +timeout=200000

TESTS += buffer_lost_discard
TEST_buffer_lost_discard_BENCH := buffer_tb
TEST_buffer_lost_discard_ARGS := +seed=29 +test=lost_discard +timeout=200000

TESTS += buffer_lost_places
TEST_buffer_lost_places_BENCH := buffer_tb
TEST_buffer_lost_places_ARGS := +seed=30 +test=lost_places +timeout=200000

TESTS += buffer_lost_time_markers
TEST_buffer_lost_time_markers_BENCH := buffer_tb
TEST_buffer_lost_time_markers_ARGS := +seed=31 +test=lost_time_markers +timeout=200000

TESTS += buffer_lost_random
TEST_buffer_lost_random_BENCH := buffer_tb
TEST_buffer_lost_random_ARGS := +seed=32 +test=lost_random +timeout=400000

TESTS += buffer_wrap_joiners
TEST_buffer_wrap_joiners_BENCH := buffer_tb
TEST_buffer_wrap_joiners_ARGS := +seed=34 +test=wrap_joiners +timeout=200000

TESTS += buffer_lost_sums
TEST_buffer_lost_sums_BENCH := buffer_tb
TEST_buffer_lost_sums_ARGS := +seed=35 +test=lost_sums +timeout=200000

TESTS += buffer_lost_count_wrap
TEST_buffer_lost_count_wrap_BENCH := buffer_tb
TEST_buffer_lost_count_wrap_ARGS := +seed=36 +test=lost_count_wrap +timeout=200000

TESTS += buffer_lost_fifth_place
TEST_buffer_lost_fifth_place_BENCH := buffer_tb
TEST_buffer_lost_fifth_place_ARGS := +seed=37 +test=lost_fifth_place +timeout=200000

TESTS += buffer_lost_discard_place
TEST_buffer_lost_discard_place_BENCH := buffer_tb
TEST_buffer_lost_discard_place_ARGS := +seed=38 +test=lost_discard_place +timeout=200000

TESTS += buffer_lost_mixed
TEST_buffer_lost_mixed_BENCH := buffer_tb
TEST_buffer_lost_mixed_ARGS := +seed=39 +test=lost_mixed +timeout=1200000
