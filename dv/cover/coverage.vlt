`verilator_config

// Only the design is measured, so the testbenches and the model are built without counters
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/*/tb_*"
