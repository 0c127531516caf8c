`verilator_config
// Line and branch coverage of the RTL only: no points in the testbench (dv/) nor in the
// simulator's own library, so the instrumented builds stay close to the plain ones in size
coverage_off -file "dv/*"
coverage_off -file "*verilated_std.sv"
