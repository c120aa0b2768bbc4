`verilator_config
// the synchronizer's own flops drive the asynchronous resets of the block by design
lint_off -rule SYNCASYNCNET -file "*ej_rst_sync.v"
