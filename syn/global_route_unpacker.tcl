# Horizontal tracks of the unpacker's global route

# The floorplan's adjustments (fastroute_unpacker.tcl) guide placement. With
# them the global router kept about 110 horizontal overflows of one or two
# tracks in six clusters along the macro channels through the last 15
# congestion iterations, then dropped a clock net's non-default rule and
# started again. Just before global routing the horizontal layers therefore
# get back most of the tracks held for the detailed router: Metal3 keeps a
# tenth, and Metal5, of which global routing used 13%, keeps none. With
# Metal5 at 0.05 the global route still ended at 12 overflows of one track,
# in the two channels above the second and the eighth macro of the right
# column, 23 to 37 um inside the column's ends, where the gcells had 19 to 22
# horizontal tracks, and the incremental route after the repair that follows
# stopped on them (GRT-0232).
set_global_routing_layer_adjustment Metal3 0.1
set_global_routing_layer_adjustment Metal5 0.0
