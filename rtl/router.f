+incdir+rtl/include
rtl/router/nbk_router_data_fifo.v
rtl/router/nbk_router_port.v
rtl/router/nbk_router_wrr.v
rtl/router/nbk_router_command.v
rtl/router/nbk_route_ctrl.v
rtl/router/nbk_router.v
rtl/router/nbk_error_limiter.v
rtl/router/nbk_packet_builder.v
