# Global routing hooks

source [file join [file dirname [info script]] place_hooks.tcl]

# Override the platform's layer adjustment where a job sets its own
if {[info exists ::env(PLK_LAYER_ADJUSTMENT)]} {
  set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) \
    $::env(PLK_LAYER_ADJUSTMENT)
  puts "route_hooks: layer adjustment $::env(PLK_LAYER_ADJUSTMENT)"
}
