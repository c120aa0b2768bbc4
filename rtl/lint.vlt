`verilator_config
// the shared include files declare every width, code and offset, and no single unit uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/include/*"
