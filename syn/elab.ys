# Structural checks after elaboration
hierarchy -check -top odr_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -top odr_top
