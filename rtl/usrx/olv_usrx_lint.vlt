`verilator_config

// The packages hold constants and helpers for every unit; each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/usrx/olv_usrx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/usrx/olv_gf_pkg.sv"

// The syndrome unit reads only the codeword framing and data of the word stream
lint_off -rule UNUSEDSIGNAL -file "*rtl/usrx/olv_rs_syn.sv" -match "*'word_in'*"

// The BIP and codeword counts read only the data and codeword fields of a word
lint_off -rule UNUSEDSIGNAL -file "*rtl/usrx/olv_usrx_fs_bip.sv" -match "*'word'*"

// The counters read only the crc_fail bit of a status record and the counts and outcome of a report
lint_off -rule UNUSEDSIGNAL -file "*rtl/usrx/olv_usrx_ctl.sv" -match "*'status_in'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/usrx/olv_usrx_ctl.sv" -match "*'report_q'*"

// Assertions sample the resets on the clock, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*rtl/usrx/*.sv" -match "*rst_n*"
