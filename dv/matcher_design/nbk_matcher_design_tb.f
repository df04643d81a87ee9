-f rtl/common.f
-f rtl/hitpath_back.f
-f dv/common/checkers.f
rtl/hitpath/nbk_matcher_checker.sv
formal/nbk_matcher_props.sv
formal/nbk_matcher_props_bind.sv
rtl/router/nbk_error_limiter.v
rtl/router/nbk_packet_builder.v
rtl/router/nbk_packet_builder_checker.sv
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/matcher_design/nbk_matcher_design_tb.sv
