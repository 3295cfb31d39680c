[tasks]
prove
bmc
cover

[options]
# Every check but the take order is proved by induction. The take order checks are bounded to 16
# cycles from reset (bmc task), because each further cycle doubles the solver time.
timeout 600
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
# Yosys cannot prove the implications at the end of each unit, so the unit is read first
# without its assertions and the harness then instantiates it as a module already in the design.
read_slang --ignore-assertions sch_jtp_pkg.sv sch_jtp_formal_pkg.sv sch_ram_1r1w.sv sch_fifo.sv sch_jtp_readout.sv sch_jtp_readout_dut_formal.sv --top sch_jtp_readout_dut_formal
prove: read_slang sch_jtp_pkg.sv sch_jtp_formal_pkg.sv sch_jtp_readout_formal.sv --top sch_jtp_readout_formal -G ORDER_CHECKS=0
bmc: read_slang sch_jtp_pkg.sv sch_jtp_formal_pkg.sv sch_jtp_readout_formal.sv --top sch_jtp_readout_formal -G LEMMAS=0
cover: read_slang sch_jtp_pkg.sv sch_jtp_formal_pkg.sv sch_jtp_readout_formal.sv --top sch_jtp_readout_formal -G LEMMAS=0
prep -top sch_jtp_readout_formal

[files]
../../rtl/jtp/sch_jtp_pkg.sv
../../rtl/sch_ram_1r1w.sv
../../rtl/sch_fifo.sv
../../rtl/jtp/sch_jtp_readout.sv
sch_jtp_formal_pkg.sv
sch_jtp_readout_dut_formal.sv
sch_jtp_readout_formal.sv
