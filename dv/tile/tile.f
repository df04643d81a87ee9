--timescale 1ps/1ps
-f rtl/nbk_chip.f
-f dv/common/chip_checkers.f
+incdir+rtl/include
+incdir+dv/tile
+incdir+dv/tile_targets
+incdir+dv/tile_route
+incdir+dv/tile_time
+incdir+dv/tile_buffer
+incdir+dv/tile_ports
+incdir+dv/tile_resets
+incdir+dv/tile_queue
+incdir+dv/tile_cut
+incdir+dv/tile_overflow
+incdir+dv/tile_markers
+incdir+dv/tile_fine
+incdir+dv/tile_delta
+incdir+dv/tile_periodic
+incdir+dv/tile_flush
+incdir+dv/tile_tags
+incdir+dv/tile_span
+incdir+dv/tile_cross
+incdir+dv/tile_errors
+incdir+dv/tile_lost
+incdir+dv/tile_stale
+incdir+dv/tile_burst
dv/tile/nbk_tile_pkg.sv
dv/tile/nbk_link_line.sv
dv/tile/nbk_ctl_bfm.sv
dv/tile/nbk_fe_bfm.sv
dv/common/nbk_dll_model.sv
dv/tile/nbk_tile_tb.sv
