hierarchy -check -top gq_top
proc
flatten

# LATCHES
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH* t:$_SR_*

# COMBINATIONAL LOOPS
scc -select
select -assert-none %
select -clear

# UNDRIVEN AND MULTIPLY DRIVEN NETS, LOOPS
check -assert
