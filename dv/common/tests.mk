# Shared wrappers and the register header

BENCHES += crc8_tb
BENCH_crc8_tb_F := dv/common/nbk_crc8_tb.f
BENCH_crc8_tb_TOP := nbk_crc8_tb
BENCH_crc8_tb_OPT := -O0

TESTS += crc8_random
TEST_crc8_random_BENCH := crc8_tb
TEST_crc8_random_ARGS := +seed=1 +timeout=100000

TESTS += regs_header
TEST_regs_header_CMD := $(PYTHON) scripts/check_regs_header.py rtl/include/nbk_defs.vh include/nbk_regs.h $(TEST_DIR)/regs_header

BENCHES += fifo_tb
BENCH_fifo_tb_F := dv/common/nbk_fifo_tb.f
BENCH_fifo_tb_TOP := nbk_fifo_tb
BENCH_fifo_tb_OPT := -O0

TESTS += fifo_random
TEST_fifo_random_BENCH := fifo_tb
TEST_fifo_random_ARGS := +seed=3 +timeout=100000

BENCHES += sync_tb
BENCH_sync_tb_F := dv/common/nbk_sync_tb.f
BENCH_sync_tb_TOP := nbk_sync_tb
BENCH_sync_tb_OPT := -O0

TESTS += sync_random
TEST_sync_random_BENCH := sync_tb
TEST_sync_random_ARGS := +seed=2 +timeout=100000

# The wrapper twice: with its own model, and with SYNTHESIS set around the
# functional model of the IHP macro
SRAM_MACRO_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

BENCHES += sram_tb
BENCH_sram_tb_F := dv/common/nbk_sram_tb.f
BENCH_sram_tb_TOP := nbk_sram_tb
BENCH_sram_tb_OPT := -O0

BENCHES += sram_macro_tb
BENCH_sram_macro_tb_F := dv/common/nbk_sram_tb.f
BENCH_sram_macro_tb_TOP := nbk_sram_tb
BENCH_sram_macro_tb_OPT := -O0
BENCH_sram_macro_tb_FLAGS := -DSYNTHESIS -DFUNCTIONAL \
  $(SRAM_MACRO_DIR)/RM_IHPSG13_1P_1024x64_c2_bm_bist.v \
  $(SRAM_MACRO_DIR)/RM_IHPSG13_1P_core_behavioral_bm_bist.v

TESTS += sram_model
TEST_sram_model_BENCH := sram_tb
TEST_sram_model_ARGS := +seed=5 +timeout=100000

TESTS += sram_macro
TEST_sram_macro_BENCH := sram_macro_tb
TEST_sram_macro_ARGS := +seed=5 +timeout=100000
