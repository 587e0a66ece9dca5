`verilator_config

// The packages hold constants and helpers for every unit; each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/usrx/olv_usrx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/usrx/olv_gf_pkg.sv"
