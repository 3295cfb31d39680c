[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
# Yosys cannot prove the implications at the end of each unit, so the unit is read first
# without its assertions and the harness then instantiates it as a module already in the design.
read_slang --ignore-assertions sch_jtp_pkg.sv sch_jtp_formal_pkg.sv sch_jtp_merge.sv sch_jtp_merge_dut_formal.sv --top sch_jtp_merge_dut_formal
read_slang sch_jtp_pkg.sv sch_jtp_formal_pkg.sv sch_jtp_merge_formal.sv --top sch_jtp_merge_formal
prep -top sch_jtp_merge_formal

[files]
../../rtl/jtp/sch_jtp_pkg.sv
../../rtl/jtp/sch_jtp_merge.sv
sch_jtp_formal_pkg.sv
sch_jtp_merge_dut_formal.sv
sch_jtp_merge_formal.sv
