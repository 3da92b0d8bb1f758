read_slang -D SYNTHESIS -f rtl/blsu.f --top blsu_top
hierarchy -check -top blsu_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
