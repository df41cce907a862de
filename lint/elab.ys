hierarchy -check
proc
flatten
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert
