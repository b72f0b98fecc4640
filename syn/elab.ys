# Concurrent assertions are left to Verilator because read_slang does not take them.
read_slang --ignore-assertions -f rtl/sgn_top.f --top sgn_top
hierarchy -check -top sgn_top
proc
flatten

# LOOPS, UNDRIVEN AND MULTIPLY DRIVEN NETS
check -assert

# LATCHES
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
stat
