read_slang -f rtl/ej_top.f --top ej_top
hierarchy -check -top ej_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
