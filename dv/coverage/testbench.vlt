`verilator_config
// Leave the testbench and the unit benches out of line and branch coverage
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/tests/*"
coverage_off -file "*/dv/unit/*"
