-f rtl/common.f
-f rtl/hitpath_front.f
-f dv/common/checkers.f
rtl/hitpath/nbk_channel_checker.sv
rtl/hitpath/nbk_fine_sampler_checker.sv
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/channel_design/channel_design_tb.sv
