[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I include gold/ej_ram_1r1w.v gold/ej_prep.v gate/ej_prep.v ej_prep_miter.sv --top ej_prep_miter
prep -top ej_prep_miter
memory_map
setundef -zero -init
setundef -anyseq

[files]
include
gold
gate
dv/formal/ej_prep_miter.sv
