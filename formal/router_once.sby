# Router: exactly-once, in-order delivery per source
[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang --std 1800-2017 --top router_once_formal \
  nbk_fifo.v nbk_crc8.v nbk_router_port.v nbk_router_wrr.v nbk_router_command.v \
  nbk_route_ctrl.v nbk_router.v router_once_formal.sv
prep -top router_once_formal

[files]
rtl/include/nbk_defs.vh
rtl/common/nbk_fifo.v
rtl/common/nbk_crc8.v
rtl/router/nbk_router_port.v
rtl/router/nbk_router_wrr.v
rtl/router/nbk_router_command.v
rtl/router/nbk_route_ctrl.v
rtl/router/nbk_router.v
formal/router_once_formal.sv
