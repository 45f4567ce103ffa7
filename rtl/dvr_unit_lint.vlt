`verilator_config
// A unit linted as the top leaves the far side of its interface ports open,
// so undriven and unused interface members are expected there. The builds
// are linted without this file.
lint_off -rule UNDRIVEN -file "*rtl/dvr_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dvr_*_if.sv"
