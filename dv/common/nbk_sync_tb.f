-f rtl/common.f
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/common/nbk_sync_tb.sv
