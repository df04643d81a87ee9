-f rtl/common.f
-f rtl/link.f
-f dv/common/checkers.f
rtl/link/nbk_phase_picker_checker.sv
rtl/link/nbk_link_rx_checker.sv
rtl/link/nbk_link_tx_checker.sv
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/link_design/nbk_link_design_tb.sv
