# Channel smoke test: asynchronous discriminator, behavioural ADC, stalls,
# and the fine-time cases with ideal phase clocks

BENCHES += channel_design
BENCH_channel_design_F := dv/channel_design/channel_design_tb.f
BENCH_channel_design_TOP := nbk_channel_design_tb
BENCH_channel_design_OPT := -O0
BENCH_channel_design_FLAGS := -Wno-ZERODLY

TESTS += channel_design_smoke
TEST_channel_design_smoke_BENCH := channel_design
TEST_channel_design_smoke_ARGS := +seed=2 +timeout=200000

TESTS += channel_design_fine
TEST_channel_design_fine_BENCH := channel_design
TEST_channel_design_fine_ARGS := +seed=3 +timeout=200000 +fine_before=1 +fine_after=1

TESTS += channel_design_fine_switch
TEST_channel_design_fine_switch_BENCH := channel_design
TEST_channel_design_fine_switch_ARGS := +seed=4 +timeout=200000 +fine_before=1 +fine_after=0

TESTS += channel_design_fine_directed
TEST_channel_design_fine_directed_BENCH := channel_design
TEST_channel_design_fine_directed_ARGS := +seed=5 +timeout=20000 +test=directed

# Channel array on four channels: fan-out q, injection fine value, events

BENCHES += channel_array_design
BENCH_channel_array_design_F := dv/channel_design/channel_array_design_tb.f
BENCH_channel_array_design_TOP := nbk_channel_array_design_tb
BENCH_channel_array_design_OPT := -O0
BENCH_channel_array_design_FLAGS := -Wno-ZERODLY

TESTS += channel_array_design_fine
TEST_channel_array_design_fine_BENCH := channel_array_design
TEST_channel_array_design_fine_ARGS := +seed=6 +timeout=5000
