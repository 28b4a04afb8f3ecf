# =============================================================================
# fastroute.tcl : global routing capacity per layer
# =============================================================================

# Metal1 is not a routing layer, so every cell pin is reached by a via from
# Metal2, and those pin vias take Metal2 and Metal3 tracks that global
# routing does not see. With the platform's 5 % reduction on every layer
# the guides packed Metal2 and Metal3 and left Metal4 and Metal5 almost
# empty, and detailed routing ended in thousands of Metal2 shorts. The lower
# layers are therefore given to global routing at half and two thirds of
# their tracks.
set_global_routing_layer_adjustment Metal2 0.50
set_global_routing_layer_adjustment Metal3 0.35
set_global_routing_layer_adjustment Metal4 0.10
set_global_routing_layer_adjustment Metal5 0.10

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
