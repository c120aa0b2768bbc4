# every unit testbench of ej_esp has its own rules file here
include $(sort $(wildcard dv/esp/ej_esp*.mk))
