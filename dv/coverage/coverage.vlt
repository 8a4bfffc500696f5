`verilator_config

// count the RTL only; cover points in the checkers stay counted
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/sva/*"
coverage_off -file "*rtl/macros/*"
