[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
# Yosys cannot prove the implications at the end of each unit, so the unit is read first
# without its assertions and the harness then instantiates it as a module already in the design.
read_slang --ignore-assertions sch_jtp_pkg.sv sch_jtp_formal_pkg.sv sch_jtp_accept_queue.sv sch_jtp_accept_queue_dut_formal.sv --top sch_jtp_accept_queue_dut_formal
read_slang sch_jtp_pkg.sv sch_jtp_formal_pkg.sv sch_jtp_accept_queue_formal.sv --top sch_jtp_accept_queue_formal
prep -top sch_jtp_accept_queue_formal

[files]
../../rtl/jtp/sch_jtp_pkg.sv
../../rtl/jtp/sch_jtp_accept_queue.sv
sch_jtp_formal_pkg.sv
sch_jtp_accept_queue_dut_formal.sv
sch_jtp_accept_queue_formal.sv
