[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I include gold/ej_ram_1r1w.v gold/ej_cov_scale.v gold/ej_cov_group.v gold/ej_cov_ops.v gold/ej_cov.v gate/ej_cov.v ej_cov_miter.sv --top ej_cov_miter
prep -top ej_cov_miter
memory_map
setundef -anyseq
opt_expr
opt_clean

[files]
include
gold
gate
dv/formal/ej_cov_miter.sv
