--timescale 1ps/1ps
+incdir+rtl/include
+incdir+dv/tile
dv/tile/nbk_tile_pkg.sv
dv/tile/nbk_link_line.sv
dv/tile/nbk_ctl_bfm.sv
dv/tile/nbk_link_bfm_tb.sv
