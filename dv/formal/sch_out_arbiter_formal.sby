[tasks]
prove
cover

[options]
timeout 1200
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
# Yosys cannot prove the implications at the end of each unit, so the unit is read first
# without its assertions and the harness then instantiates it as a module already in the design.
read_slang --ignore-assertions sch_pkg.sv sch_formal_pkg.sv sch_ram_1r1w.sv sch_fifo.sv sch_raw_credit.sv sch_out_buffer.sv sch_out_arbiter.sv sch_out_arbiter_dut_formal.sv --top sch_out_arbiter_dut_formal
read_slang sch_pkg.sv sch_formal_pkg.sv sch_out_arbiter_formal.sv --top sch_out_arbiter_formal
prep -top sch_out_arbiter_formal

[files]
../../rtl/sch_pkg.sv
../../rtl/sch_ram_1r1w.sv
../../rtl/sch_fifo.sv
../../rtl/sch_raw_credit.sv
../../rtl/sch_out_buffer.sv
../../rtl/sch_out_arbiter.sv
sch_formal_pkg.sv
sch_out_arbiter_dut_formal.sv
sch_out_arbiter_formal.sv
