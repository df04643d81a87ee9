+incdir+rtl/include
+incdir+dv/common
-f rtl/common.f
-f rtl/hitpath_back.f
rtl/hitpath/nbk_hit_buffer_checker.sv
dv/cover/nbk_buffer_cover.sv
rtl/common/nbk_fifo_checker.sv
dv/common/nbk_sram_checker.sv
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/buffer/nbk_buffer_tb.sv
