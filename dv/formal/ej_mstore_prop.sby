[tasks]
prove
cover
sched4
sched5
sched6
sched_cover
misread
misread_cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 6
# the harness windows and written flags make the store rules inductive, so
# k-induction closes at depth 3
sched4: mode prove
sched4: depth 3
sched5: mode prove
sched5: depth 3
sched6: mode prove
sched6: depth 3
sched_cover: mode cover
# the last cover, a V row read at M = 6, is reached at step 80
sched_cover: depth 84
misread: mode prove
misread: depth 5
misread_cover: mode cover
misread_cover: depth 8

[engines]
# bitwuzla, because yices needs minutes a step on the XOR trees of the parity bits
prove: smtbmc bitwuzla
cover: smtbmc yices
sched4: smtbmc yices
sched5: smtbmc yices
sched6: smtbmc yices
sched_cover: smtbmc yices
misread: smtbmc bitwuzla
misread_cover: smtbmc yices

[script]
prove: read_slang -I. ej_ram_1r1w.v ej_mstore.v ej_mstore_prop.sv --top ej_mstore_prop
cover: read_slang -I. ej_ram_1r1w.v ej_mstore.v ej_mstore_prop.sv --top ej_mstore_prop
misread: read_slang -D MISREAD -I. ej_ram_1r1w.v ej_mstore.v ej_mstore_prop.sv --top ej_mstore_prop
misread_cover: read_slang -D MISREAD -I. ej_ram_1r1w.v ej_mstore.v ej_mstore_prop.sv --top ej_mstore_prop
sched4: read_slang -I. -G M_LOW=4 -G M_HIGH=4 ej_ram_1r1w.v ej_mstore.v ej_jac_order.v ej_jac_angle.v ej_jac_sort.v ej_jac_rows.v ej_jac_pass.v ej_jac.v ej_mstore_sched_prop.sv --top ej_mstore_sched_prop
sched5: read_slang -I. -G M_LOW=5 -G M_HIGH=5 ej_ram_1r1w.v ej_mstore.v ej_jac_order.v ej_jac_angle.v ej_jac_sort.v ej_jac_rows.v ej_jac_pass.v ej_jac.v ej_mstore_sched_prop.sv --top ej_mstore_sched_prop
sched6: read_slang -I. -G M_LOW=6 -G M_HIGH=6 ej_ram_1r1w.v ej_mstore.v ej_jac_order.v ej_jac_angle.v ej_jac_sort.v ej_jac_rows.v ej_jac_pass.v ej_jac.v ej_mstore_sched_prop.sv --top ej_mstore_sched_prop
sched_cover: read_slang -I. -G M_LOW=4 -G M_HIGH=6 ej_ram_1r1w.v ej_mstore.v ej_jac_order.v ej_jac_angle.v ej_jac_sort.v ej_jac_rows.v ej_jac_pass.v ej_jac.v ej_mstore_sched_prop.sv --top ej_mstore_sched_prop
prove: prep -top ej_mstore_prop
cover: prep -top ej_mstore_prop
# the banks' read registers are cut free and tied to the word served by the harness
misread: prep -top ej_mstore_prop
misread: cutpoint w:*rd_data_q
misread_cover: prep -top ej_mstore_prop
misread_cover: cutpoint w:*rd_data_q
sched4: prep -top ej_mstore_sched_prop
sched5: prep -top ej_mstore_sched_prop
sched6: prep -top ej_mstore_sched_prop
# The angle done flag and the convergence test depend on matrix values and
# CORDIC results, so they are cut free. A free signal only adds traces, and a
# rule proved with the cuts holds in the design.
sched4: cutpoint w:u_jac.ang_done w:u_jac.jac_converged
sched5: cutpoint w:u_jac.ang_done w:u_jac.jac_converged
sched6: cutpoint w:u_jac.ang_done w:u_jac.jac_converged
sched4: opt_clean
sched5: opt_clean
sched6: opt_clean
sched_cover: prep -top ej_mstore_sched_prop
sched_cover: cutpoint w:u_jac.ang_done w:u_jac.jac_converged
sched_cover: opt_clean

[files]
rtl/include/ej_defs.vh
rtl/include/ej_layout.vh
rtl/ej_ram_1r1w.v
rtl/ej_mstore.v
rtl/ej_jac_order.v
rtl/ej_jac_angle.v
rtl/ej_jac_sort.v
rtl/ej_jac_rows.v
rtl/ej_jac_pass.v
rtl/ej_jac.v
dv/formal/ej_mstore_prop.sv
dv/formal/ej_mstore_sched_prop.sv
