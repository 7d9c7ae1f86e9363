# Global routing layers and capacity

# Reserve 40 % of the tracks of every routing layer
# The platform's 25 % lets global routing fill layers that the detailed router
# can't finish on ASAP7, where every wire has its own spacing and via rules
# and the macro pins crowd their edge. The spare tracks go to pin access and
# to the detailed router's repair passes.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.40

# Route clocks from M4 and signals from M2, both up to M7
set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
