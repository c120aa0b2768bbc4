[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. ej_jobq.v ej_res.v ej_jobq_prop.sv --top ej_jobq_prop
prep -top ej_jobq_prop
techmap t:$shiftx
setundef -anyseq

[files]
rtl/include/ej_defs.vh
rtl/include/ej_layout.vh
rtl/include/ej_regmap.vh
rtl/ej_jobq.v
rtl/ej_res.v
dv/formal/ej_jobq_prop.sv
