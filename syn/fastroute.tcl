# Global routing layers of the units with many ports
# Most detailed-routing violations of these units are Metal2 spacing and
# shorts at cell pins, so the global router leaves more of Metal2 to pin
# access and puts more of the wiring on Metal4 and Metal5.
set_global_routing_layer_adjustment Metal2 0.7
set_global_routing_layer_adjustment Metal3 0.5
set_global_routing_layer_adjustment Metal4 0.3
set_global_routing_layer_adjustment Metal5 0.3
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
