`verilator_config

// The package holds constants and helpers for every unit; a given build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/olv_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/olv_pkg.sv" -match "*function variable*"

// Assertions sample the resets on the clock, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*rtl/olv_dba.sv" -match "*rst_n*"

// The sr build has no hint engine, so the hint port and the hint requester slot are left open
lint_off -rule UNUSEDSIGNAL -file "*rtl/olv_dba.sv" -match "*'hint_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/olv_dba.sv" -match "*'hint_in'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/olv_dba.sv" -match "*'tc_gnt'\[1\]*"

// Intake and the hint engine write blind and take no read data
lint_off -rule UNUSEDSIGNAL -file "*rtl/olv_dba.sv" -match "*'tc_rvalid'\[1:0\]*"

// The sr build has no hint lanes, so their enables go nowhere
lint_off -rule UNUSEDSIGNAL -file "*rtl/olv_mem.sv" -match "*'tc_lane_req'\[8:5\]*"
