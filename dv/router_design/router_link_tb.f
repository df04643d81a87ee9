-f rtl/common.f
-f rtl/router.f
rtl/link/nbk_8b10b_enc.v
rtl/link/nbk_prbs7.v
rtl/link/nbk_link_tx.v
-f dv/common/checkers.f
rtl/router/nbk_router_checker.sv
rtl/router/nbk_router_port_checker.sv
rtl/link/nbk_link_tx_checker.sv
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/router_design/router_link_tb.sv
