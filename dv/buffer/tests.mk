# Hit buffer overflow against a model of the buffer run

BENCHES += buffer_tb
BENCH_buffer_tb_F := dv/buffer/nbk_buffer_tb.f
BENCH_buffer_tb_TOP := nbk_buffer_tb
BENCH_buffer_tb_OPT := -O0

TESTS += buffer_fold_run
TEST_buffer_fold_run_BENCH := buffer_tb
TEST_buffer_fold_run_ARGS := +seed=21 +timeout=200000
