# Fine-time sampler against its own reference model, phases from the DLL model

BENCHES += fine_sampler_tb
BENCH_fine_sampler_tb_F := dv/fine_sampler/nbk_fine_sampler_tb.f
BENCH_fine_sampler_tb_TOP := nbk_fine_sampler_tb
BENCH_fine_sampler_tb_OPT := -O1
BENCH_fine_sampler_tb_FLAGS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-ZERODLY

TESTS += fine_sampler_ideal
TEST_fine_sampler_ideal_BENCH := fine_sampler_tb
TEST_fine_sampler_ideal_ARGS := +seed=61 +test=ideal +timeout=200000

TESTS += fine_sampler_offsets
TEST_fine_sampler_offsets_BENCH := fine_sampler_tb
TEST_fine_sampler_offsets_ARGS := +seed=62 +test=offsets +timeout=550000

TESTS += fine_sampler_stopped
TEST_fine_sampler_stopped_BENCH := fine_sampler_tb
TEST_fine_sampler_stopped_ARGS := +seed=63 +test=stopped +timeout=800000

TESTS += fine_sampler_never_started
TEST_fine_sampler_never_started_BENCH := fine_sampler_tb
TEST_fine_sampler_never_started_ARGS := +seed=64 +test=never_started +never_started=7 +timeout=200000

TESTS += fine_sampler_never_started_phase2
TEST_fine_sampler_never_started_phase2_BENCH := fine_sampler_tb
TEST_fine_sampler_never_started_phase2_ARGS := +seed=65 +test=never_started +never_started=2 +timeout=200000

TESTS += fine_sampler_coincidence
TEST_fine_sampler_coincidence_BENCH := fine_sampler_tb
TEST_fine_sampler_coincidence_ARGS := +seed=66 +test=coincidence +timeout=100000

TESTS += fine_sampler_reset
TEST_fine_sampler_reset_BENCH := fine_sampler_tb
TEST_fine_sampler_reset_ARGS := +seed=67 +test=reset +timeout=100000
