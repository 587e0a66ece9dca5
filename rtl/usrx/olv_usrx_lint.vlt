`verilator_config

// The packages hold constants and helpers for every unit; each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/usrx/olv_usrx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/usrx/olv_gf_pkg.sv"

// The syndrome unit reads only the codeword framing and data of the word stream
lint_off -rule UNUSEDSIGNAL -file "*rtl/usrx/olv_rs_syn.sv" -match "*'word_in'*"
