-f rtl/common.f
-f dv/common/checkers.f
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/common/nbk_fifo_tb.sv
