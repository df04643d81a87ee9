+incdir+rtl/include
rtl/config/nbk_config_counter.v
rtl/config/nbk_config_port_status.v
rtl/config/nbk_config_channel_status.v
rtl/config/nbk_config_chip_status.v
rtl/config/nbk_config_fine_status.v
rtl/config/nbk_config_command.v
rtl/config/nbk_config_regs.v
rtl/config/nbk_config.v
