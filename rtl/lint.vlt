`verilator_config
// the synchronizer's own flops drive the asynchronous resets of the block by design
lint_off -rule SYNCASYNCNET -file "*ej_rst_sync.v"
// the pad bits of a register-file macro word above the array's width are never read
lint_off -rule UNUSEDSIGNAL -file "*ej_ram_1r1w.v" -match "*rf_rd_data*"
// the pairing window requests and the arm-0 stop of ej_spec are inputs of ej_prep, which does not take them yet
lint_off -rule UNUSEDSIGNAL -file "*ej_top.v" -match "*spec_arm0_stop*"
lint_off -rule UNUSEDSIGNAL -file "*ej_top.v" -match "*spec_pair_*"
