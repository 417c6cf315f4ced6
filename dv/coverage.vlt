`verilator_config

// Lines and branches are counted in the RTL only. Cover points count everywhere.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
