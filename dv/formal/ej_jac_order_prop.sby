[tasks]
small
m16
cover

[options]
small: mode prove
m16: mode prove
cover: mode cover
cover: depth 20

[engines]
small: abc pdr
m16: abc pdr
cover: smtbmc yices

[script]
small: read_slang -I. -G M_LOW=4 -G M_HIGH=6 ej_jac_order.v ej_jac_order_prop.sv --top ej_jac_order_prop
m16: read_slang -I. -G M_LOW=16 -G M_HIGH=16 ej_jac_order.v ej_jac_order_prop.sv --top ej_jac_order_prop
cover: read_slang -I. -G M_LOW=4 -G M_HIGH=6 ej_jac_order.v ej_jac_order_prop.sv --top ej_jac_order_prop
prep -top ej_jac_order_prop

[files]
rtl/include/ej_defs.vh
rtl/ej_jac_order.v
dv/formal/ej_jac_order_prop.sv
