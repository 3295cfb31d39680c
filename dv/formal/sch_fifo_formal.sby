[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
# Yosys cannot prove the implications at the end of each unit, so the unit is read first
# without its assertions and the harness then instantiates it as a module already in the design.
read_slang --ignore-assertions sch_pkg.sv sch_formal_pkg.sv sch_fifo.sv sch_fifo_dut_formal.sv --top sch_fifo_dut_formal
read_slang sch_pkg.sv sch_formal_pkg.sv sch_fifo_formal.sv --top sch_fifo_formal
prep -top sch_fifo_formal

[files]
../../rtl/sch_pkg.sv
../../rtl/sch_fifo.sv
sch_formal_pkg.sv
sch_fifo_dut_formal.sv
sch_fifo_formal.sv
