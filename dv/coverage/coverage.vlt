`verilator_config
// Line and branch coverage of the RTL only: no points in the testbench (dv/) nor in the
// simulator's own library, so the instrumented builds stay close to the plain ones in size
coverage_off -file "dv/*"
coverage_off -file "*verilated_std.sv"
// The shared packages (types, constants and the register map's decode functions) carry no
// points: which of their functions Verilator instruments depends on how it inlines the callers
// (with the ranges 12 to 14 served, 184 line points of the register package appeared, 24 of them
// hit). Their logic is measured through the modules that call them; the README lists this as a
// known issue.
coverage_off -file "rtl/pkg/*"
