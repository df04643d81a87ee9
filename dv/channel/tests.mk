# Channel controller against a reference model written from the specification

BENCHES += channel_tb
BENCH_channel_tb_F := dv/channel/nbk_channel_tb.f
BENCH_channel_tb_TOP := nbk_channel_tb
BENCH_channel_tb_OPT := -O1
BENCH_channel_tb_FLAGS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-ZERODLY

TESTS += channel_random_1
TEST_channel_random_1_BENCH := channel_tb
TEST_channel_random_1_ARGS := +seed=31 +test=random +timeout=1500000

TESTS += channel_random_2
TEST_channel_random_2_BENCH := channel_tb
TEST_channel_random_2_ARGS := +seed=32 +test=random +timeout=1500000

TESTS += channel_random_3
TEST_channel_random_3_BENCH := channel_tb
TEST_channel_random_3_ARGS := +seed=33 +test=random +timeout=1500000

TESTS += channel_holdoff
TEST_channel_holdoff_BENCH := channel_tb
TEST_channel_holdoff_ARGS := +seed=34 +test=holdoff +timeout=1500000

TESTS += channel_deadline
TEST_channel_deadline_BENCH := channel_tb
TEST_channel_deadline_ARGS := +seed=35 +test=deadline +timeout=1500000

TESTS += channel_drops
TEST_channel_drops_BENCH := channel_tb
TEST_channel_drops_ARGS := +seed=36 +test=drops +timeout=1500000

TESTS += channel_sources
TEST_channel_sources_BENCH := channel_tb
TEST_channel_sources_ARGS := +seed=37 +test=sources +timeout=1500000

TESTS += channel_inject
TEST_channel_inject_BENCH := channel_tb
TEST_channel_inject_ARGS := +seed=38 +test=inject +timeout=1500000

TESTS += channel_samples
TEST_channel_samples_BENCH := channel_tb
TEST_channel_samples_ARGS := +seed=39 +test=samples +timeout=1500000

TESTS += channel_fine
TEST_channel_fine_BENCH := channel_tb
TEST_channel_fine_ARGS := +seed=40 +test=fine +timeout=1500000
