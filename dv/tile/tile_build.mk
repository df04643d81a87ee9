# Read after Verilator's makefile of a tile bench. Verilator inlines the test
# tasks at every call, so the testbench module's C++ runs to tens of
# megabytes and takes over twenty minutes at -O1. It runs only between
# transactions, so it is compiled at -O0, without the precompiled header that
# was built at the bench's own level.
Vnbk_tile_tb_nbk_tile_tb__%.o: override OPT_FAST := -O0
Vnbk_tile_tb_nbk_tile_tb__%.o: override VK_PCH_I_FAST := -include Vnbk_tile_tb__pch.h
