`verilator_config
// the synchronizer's own flops drive the asynchronous resets of the block by design
lint_off -rule SYNCASYNCNET -file "*ej_rst_sync.v"
// the pad bits of a register-file macro word above the array's width are never read
lint_off -rule UNUSEDSIGNAL -file "*ej_ram_1r1w.v" -match "*rf_rd_data*"
