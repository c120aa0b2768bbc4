[gold]
read_slang -I include gold/ej_jobq.v --top ej_jobq
prep -top ej_jobq
flatten
memory_map
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -I include gate/ej_jobq.v --top ej_jobq
prep -top ej_jobq
flatten
memory_map
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# the addend is read only in ST_CHECK, which the descriptor load enters
[match ej_jobq]
gold-nomatch span_addend_q
gold-nomatch state_q
gold-nomatch desc_done
gold-nomatch check_done

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
