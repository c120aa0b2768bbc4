[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. ej_cordic.v ej_cordic_prop.sv --top ej_cordic_prop
prep -top ej_cordic_prop

[files]
rtl/include/ej_defs.vh
rtl/include/ej_layout.vh
rtl/include/ej_cordic_tables.vh
rtl/ej_cordic.v
dv/formal/ej_cordic_prop.sv
