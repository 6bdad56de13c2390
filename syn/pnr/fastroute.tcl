# ============================================================================
# fastroute.tcl : global-routing layers and capacity of a unit run
# ============================================================================
# The platform reserves 5 % of every layer. Metal2 and Metal3 carry the pin
# access of the standard cells, and the detailed router found most of its
# spacing violations and shorts there while Metal4 and Metal5 stayed nearly
# empty, so more of their tracks are held back from the global router.
set_global_routing_layer_adjustment Metal2 0.35
set_global_routing_layer_adjustment Metal3 0.20
set_global_routing_layer_adjustment Metal4 0.05
set_global_routing_layer_adjustment Metal5 0.05

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
