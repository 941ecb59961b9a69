`verilator_config

// Count design lines only, because testbench lines are never reported and their
// counters slow every simulation
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/model/*"
coverage_off -file "*/dv/checkers/*"
coverage_off -file "*/dv/formal/*"
