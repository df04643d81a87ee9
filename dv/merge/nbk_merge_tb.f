+incdir+rtl/include
+incdir+dv/common
-f rtl/common.f
-f rtl/hitpath_front.f
rtl/hitpath/nbk_merge_checker.sv
rtl/common/nbk_fifo_checker.sv
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/merge/nbk_merge_tb.sv
