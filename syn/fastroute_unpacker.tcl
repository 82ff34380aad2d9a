# Global routing layers of the unpacker

# Metal2 keeps half its tracks for pin access, as in the other dense units.
# The layers that carry the macro nets along the channels and across the
# columns keep most of theirs, because derating every layer by half left
# about 1,900 overflows around the macro columns.
set_global_routing_layer_adjustment Metal2 0.5
set_global_routing_layer_adjustment Metal3 0.2
set_global_routing_layer_adjustment Metal4 0.2
set_global_routing_layer_adjustment Metal5 0.1
set_global_routing_layer_adjustment TopMetal1 0.1

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
