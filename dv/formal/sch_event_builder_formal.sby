[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
# Yosys cannot prove the implications at the end of each unit, so the unit is read first
# without its assertions and the harness then instantiates it as a module already in the design.
read_slang --ignore-assertions sch_pkg.sv sch_formal_pkg.sv sch_ram_1r1w.sv sch_event_builder.sv sch_event_builder_dut_formal.sv --top sch_event_builder_dut_formal
read_slang sch_pkg.sv sch_formal_pkg.sv sch_event_builder_formal.sv --top sch_event_builder_formal
prep -top sch_event_builder_formal

[files]
../../rtl/sch_pkg.sv
../../rtl/sch_ram_1r1w.sv
../../rtl/sch_event_builder.sv
sch_formal_pkg.sv
sch_event_builder_dut_formal.sv
sch_event_builder_formal.sv
