+incdir+rtl/include
+incdir+dv/common
-f rtl/common.f
-f rtl/hitpath_front.f
-f rtl/hitpath_back.f
-f dv/common/checkers.f
rtl/hitpath/nbk_channel_checker.sv
rtl/hitpath/nbk_hit_buffer_checker.sv
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/review/nbk_review_drop_tb.sv
