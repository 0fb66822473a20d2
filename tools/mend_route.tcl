# Mend the routing read back from DEF

# OpenROAD's router leaves the minimum area of a polygon that touches a pin unchecked, so a short stub at
# a macro pin stays under it. finish_route mends such markers where they are and leaves the rest alone.
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set markers_left [finish_route -verbose]
puts "route markers left after mending: $markers_left"
