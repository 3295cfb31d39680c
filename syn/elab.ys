read_slang --ignore-assertions -F rtl/sch_top.f --top sch_top
hierarchy -check -top sch_top
proc
flatten

# no latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr

# no loops, undriven or multiply driven nets
check -assert
