`verilator_config

// Count lines and branches in the RTL alone. The checkers' cover properties are still counted, because
// coverage_off leaves the --coverage-user points in place.
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/checkers/*"
coverage_off -file "*/dv/unit/*"
