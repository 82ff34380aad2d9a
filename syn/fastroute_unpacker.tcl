# Global routing layers of the unpacker

# Metal2 keeps half its tracks for pin access, as in the other dense units.
# The layers that carry the macro nets along the channels and across the
# columns keep most of theirs, because derating every layer by half left
# about 1,900 overflows around the macro columns. The horizontal layers keep
# nearly all of theirs: with Metal3 at 0.2 and Metal5 at 0.1, about 110
# horizontal overflows of one or two tracks stayed in six clusters along the
# macro channels through the last 15 congestion iterations.
set_global_routing_layer_adjustment Metal2 0.5
set_global_routing_layer_adjustment Metal3 0.1
set_global_routing_layer_adjustment Metal4 0.2
set_global_routing_layer_adjustment Metal5 0.05
set_global_routing_layer_adjustment TopMetal1 0.1

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
