[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
# Yosys cannot prove the implications at the end of each unit, so the unit is read first
# without its assertions and the harness then instantiates it as a module already in the design.
read_slang --ignore-assertions sch_pkg.sv sch_formal_pkg.sv sch_scheduler.sv sch_scheduler_dut_formal.sv --top sch_scheduler_dut_formal
read_slang sch_pkg.sv sch_formal_pkg.sv sch_scheduler_formal.sv --top sch_scheduler_formal
prep -top sch_scheduler_formal

[files]
../../rtl/sch_pkg.sv
../../rtl/sch_scheduler.sv
sch_formal_pkg.sv
sch_scheduler_dut_formal.sv
sch_scheduler_formal.sv
