# Hit buffer overflow against a model of the buffer run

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
