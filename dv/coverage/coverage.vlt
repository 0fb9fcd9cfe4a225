`verilator_config

// testbench, models and checkers carry no line points; their cover properties stay
coverage_off -file "dv/*"
