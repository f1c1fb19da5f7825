# =============================================================================
# fastroute.tcl : global routing layers and capacity
# =============================================================================

# The lower layers carry the pin access of every cell, so the global router
# sees less of their capacity and moves long nets to Metal4 and Metal5.
set_global_routing_layer_adjustment Metal2 0.40
set_global_routing_layer_adjustment Metal3 0.30
set_global_routing_layer_adjustment Metal4 0.20
set_global_routing_layer_adjustment Metal5 0.20

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
