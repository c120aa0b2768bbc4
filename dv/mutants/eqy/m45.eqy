[gold]
read_slang -I include gold/ej_esp_pen_src.v gold/ej_esp_pen.v --top ej_esp_pen
prep -top ej_esp_pen

[gate]
read_slang -I include gate/ej_esp_pen_src.v gate/ej_esp_pen.v --top ej_esp_pen
prep -top ej_esp_pen

[strategy sat]
use sat
depth 5
