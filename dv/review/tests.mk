# Probe after picker moves, queue flow control, combined-mode tags, test-mode
# and link-reset timeouts, drop runs, the moving command enable and a command
# right behind a rename

BENCHES += review_timing_tb
BENCH_review_timing_tb_F := dv/review/nbk_review_timing_tb.f
BENCH_review_timing_tb_TOP := nbk_review_timing_tb
BENCH_review_timing_tb_OPT := -O0

TESTS += review_probe_repick
TEST_review_probe_repick_BENCH := review_timing_tb
TEST_review_probe_repick_ARGS := +seed=41 +timeout=100000

BENCHES += review_matcher_tb
BENCH_review_matcher_tb_F := dv/review/nbk_review_matcher_tb.f
BENCH_review_matcher_tb_TOP := nbk_review_matcher_tb
BENCH_review_matcher_tb_OPT := -O0

TESTS += review_combined_untagged
TEST_review_combined_untagged_BENCH := review_matcher_tb
TEST_review_combined_untagged_ARGS := +seed=43 +timeout=20000

BENCHES += review_drop_tb
BENCH_review_drop_tb_F := dv/review/nbk_review_drop_tb.f
BENCH_review_drop_tb_TOP := nbk_review_drop_tb
BENCH_review_drop_tb_OPT := -O0

TESTS += review_drop_run_room
TEST_review_drop_run_room_BENCH := review_drop_tb
TEST_review_drop_run_room_ARGS := +seed=45 +timeout=60000

# The same bench, hit buffer only, also checking the hit count at the reserve
TESTS += review_buffer_reserve
TEST_review_buffer_reserve_BENCH := review_drop_tb
TEST_review_buffer_reserve_ARGS := +seed=46 +timeout=40000 +buffer_only +check_reserve

BENCHES += review_route_tb
BENCH_review_route_tb_F := dv/review/nbk_review_route_tb.f
BENCH_review_route_tb_TOP := nbk_review_route_tb
BENCH_review_route_tb_OPT := -O0
BENCH_review_route_tb_FLAGS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

TESTS += review_cmd_queue_flow
TEST_review_cmd_queue_flow_BENCH := review_route_tb
TEST_review_cmd_queue_flow_ARGS := +seed=42 +test=cmd_flow +timeout=300000

TESTS += review_test_mode_timeout
TEST_review_test_mode_timeout_BENCH := review_route_tb
TEST_review_test_mode_timeout_ARGS := +seed=44 +test=test_mode +timeout=100000

TESTS += review_cmd_enable_move
TEST_review_cmd_enable_move_BENCH := review_route_tb
TEST_review_cmd_enable_move_ARGS := +seed=47 +test=cmd_enable +timeout=100000

TESTS += review_rename_next_command
TEST_review_rename_next_command_BENCH := review_route_tb
TEST_review_rename_next_command_ARGS := +seed=48 +test=rename +timeout=100000
