# Elaboration check of the synthesis build
read_slang -D SYNTHESIS -D BRY_ASAP7_MACROS --ignore-assertions -f rtl/bry.f syn/bry_macros_bb.sv --top bry_top
hierarchy -check -top bry_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -allow-tbuf
stat -top bry_top
