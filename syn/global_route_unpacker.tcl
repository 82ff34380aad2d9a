# Horizontal tracks of the unpacker's global route

# The floorplan's adjustments (fastroute_unpacker.tcl) guide placement. With
# them the global router kept about 110 horizontal overflows of one or two
# tracks in six clusters along the macro channels through the last 15
# congestion iterations, then dropped a clock net's non-default rule and
# started again. Just before global routing the horizontal layers therefore
# get back most of the tracks held for the detailed router.
set_global_routing_layer_adjustment Metal3 0.1
set_global_routing_layer_adjustment Metal5 0.05
