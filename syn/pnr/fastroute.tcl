# Global routing layers of the large units

# Keep the platform's 25% on every layer, then take more from M2 and M3
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.25
set_global_routing_layer_adjustment M2 $::env(SFL_GRT_ADJUST_M2)
set_global_routing_layer_adjustment M3 $::env(SFL_GRT_ADJUST_M3)

set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
