# every build of the Makefile's list: no latches, loops, undriven or multiply driven nets
read_slang --ignore-assertions -F rtl/jtp/sch_jtp_top.f syn/sch_jtp_build.sv --top sch_jtp_build -G LINKS=16 -G TOP_K=6
hierarchy -check -top sch_jtp_build
proc
flatten

select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert

design -reset
read_slang --ignore-assertions -F rtl/jtp/sch_jtp_top.f syn/sch_jtp_build.sv --top sch_jtp_build -G LINKS=8 -G TOP_K=4
hierarchy -check -top sch_jtp_build
proc
flatten

select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert

design -reset
read_slang --ignore-assertions -F rtl/jtp/sch_jtp_top.f syn/sch_jtp_build.sv --top sch_jtp_build -G LINKS=16 -G TOP_K=8
hierarchy -check -top sch_jtp_build
proc
flatten

select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert
