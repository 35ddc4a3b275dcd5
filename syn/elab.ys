# Elaboration checks on a design already read by read_slang
hierarchy -check
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
check -assert
