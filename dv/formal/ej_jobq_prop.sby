[tasks]
prove
progress
cover
progress_cover

[options]
prove: mode prove
progress: mode prove
cover: mode cover
cover: depth 60
progress_cover: mode cover
progress_cover: depth 40

[engines]
prove: abc pdr
progress: abc pdr
cover: smtbmc yices
progress_cover: smtbmc yices

[script]
prove: read_slang -I. ej_jobq.v ej_res.v ej_jobq_prop.sv --top ej_jobq_prop
cover: read_slang -I. ej_jobq.v ej_res.v ej_jobq_prop.sv --top ej_jobq_prop
progress: read_slang -I. -G BOUNDED=1 ej_jobq.v ej_res.v ej_jobq_prop.sv --top ej_jobq_prop
progress_cover: read_slang -I. -G BOUNDED=1 ej_jobq.v ej_res.v ej_jobq_prop.sv --top ej_jobq_prop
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
