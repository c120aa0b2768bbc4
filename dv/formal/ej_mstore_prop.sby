[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
read_slang -I. ej_ram_1r1w.v ej_mstore.v ej_mstore_prop.sv --top ej_mstore_prop
prep -top ej_mstore_prop

[files]
rtl/include/ej_defs.vh
rtl/include/ej_layout.vh
rtl/ej_ram_1r1w.v
rtl/ej_mstore.v
dv/formal/ej_mstore_prop.sv
