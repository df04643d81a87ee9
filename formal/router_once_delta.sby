# Router with loss markers: the delivery and progress properties of
# router_once with MODE.delta and lost start-of-packet free, the far end
# starting one packet after XOFF, bounded. Data FIFOs of 4 packets with XOFF
# at 2 and XON at 1.
[tasks]
proof
cover

[options]
proof: mode bmc
proof: depth 12
cover: mode cover
cover: depth 16

[engines]
proof: abc bmc3
cover: btor btormc

[script]
proof: read_slang --std 1800-2017 -D DELTA -D NO_INVARIANTS --top router_once_formal \
cover: read_slang --std 1800-2017 -D DELTA -D COVER -D NO_INVARIANTS --top router_once_formal \
  nbk_fifo.v nbk_crc8.v nbk_router_data_fifo.v nbk_router_port.v nbk_router_wrr.v \
  nbk_router_command.v nbk_route_ctrl.v nbk_router.v router_once_formal.sv
prep -top router_once_formal
cover: memory_map

[files]
nbk_defs.vh build/formal/include/nbk_defs_router.vh
rtl/common/nbk_fifo.v
rtl/common/nbk_crc8.v
rtl/router/nbk_router_data_fifo.v
rtl/router/nbk_router_port.v
rtl/router/nbk_router_wrr.v
rtl/router/nbk_router_command.v
rtl/router/nbk_route_ctrl.v
rtl/router/nbk_router.v
formal/router_once_formal.sv
