# Floorplan hook for the joined plk_top

# Skip the flow's dead-logic pass, because each unit was already cleaned at
# its own synthesis. The pass looks up the driver of a net once per load, so it
# grows with the square of the fanout and never finishes on the synchronized
# reset of plk_top, a single net of some 100,000 loads.
proc eliminate_dead_logic {args} {
  puts "floorplan: dead logic already removed by the unit synthesis runs"
}
