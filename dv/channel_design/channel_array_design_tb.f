-f rtl/common.f
-f rtl/hitpath_front.f
rtl/top/nbk_channel_array.v
-f dv/common/checkers.f
rtl/hitpath/nbk_channel_checker.sv
rtl/hitpath/nbk_fine_sampler_checker.sv
rtl/top/nbk_channel_array_checker.sv
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/channel_design/channel_array_design_tb.sv
