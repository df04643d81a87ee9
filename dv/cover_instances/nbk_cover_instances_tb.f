+incdir+dv/common
dv/common/nbk_tb_watchdog.sv
dv/cover/nbk_channel_cover.sv
dv/cover/nbk_chip_cover.sv
dv/cover/nbk_link_cover.sv
dv/cover_instances/nbk_cover_instances_tb.sv
