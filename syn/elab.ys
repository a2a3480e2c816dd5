# STRUCTURE
hierarchy -check
proc
flatten

# REPORT
check
select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH* t:$_SR_*

# FAIL ON LATCHES, LOOPS, UNDRIVEN AND MULTIPLY DRIVEN NETS
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH* t:$_SR_*
check -assert
