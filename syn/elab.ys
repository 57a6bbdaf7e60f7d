# Structural checks after elaboration

# Check every module before flattening, so that a net driven on both sides of a port fails
hierarchy -check -top odr_top
proc
check -assert

# Check the flattened design
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -top odr_top
