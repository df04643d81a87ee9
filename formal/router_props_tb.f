+incdir+rtl/include
+incdir+dv/common
-f rtl/common.f
-f rtl/router.f
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
formal/nbk_router_props.sv
formal/nbk_router_props_bind.sv
formal/nbk_router_props_tb.sv
