-f rtl/common.f
-f rtl/hitpath_front.f
-f dv/common/checkers.f
rtl/hitpath/nbk_channel_checker.sv
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/common/nbk_dll_model.sv
dv/channel/nbk_channel_tb.sv
