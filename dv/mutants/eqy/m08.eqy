[gold]
read_slang -I include gold/ej_rot.v --top ej_rot
prep -top ej_rot

[gate]
read_slang -I include gate/ej_rot.v --top ej_rot
prep -top ej_rot

[strategy sat]
use sat
depth 5
