read_slang -D EJ_RAM_MACRO -f rtl/ej_top.f dv/macros/fakeregfile_32x46.v dv/macros/fakeregfile_64x64.v dv/macros/fakeregfile_128x64.v --top ej_top
hierarchy -check -top ej_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
