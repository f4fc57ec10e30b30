`verilator_config

// Count lines and branches in the RTL only
coverage_off -file "dv/tb/*"
coverage_off -file "dv/bfm/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/gen/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/formal/*"
coverage_off -file "dv/gate/*"
