`verilator_config
// Only the design is measured. The testbench's covergroups still count.
coverage_off -file "*dv/*"
coverage_off -file "*verilated_std.sv"
