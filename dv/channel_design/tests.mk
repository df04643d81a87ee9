# Channel smoke test: asynchronous discriminator, behavioural ADC, stalls

BENCHES += channel_design
BENCH_channel_design_F := dv/channel_design/channel_design_tb.f
BENCH_channel_design_TOP := nbk_channel_design_tb
BENCH_channel_design_OPT := -O0

TESTS += channel_design_smoke
TEST_channel_design_smoke_BENCH := channel_design
TEST_channel_design_smoke_ARGS := +seed=2 +timeout=200000
