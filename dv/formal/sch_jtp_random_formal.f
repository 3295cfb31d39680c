../../rtl/jtp/sch_jtp_pkg.sv
../../rtl/sch_ram_1r1w.sv
../../rtl/sch_fifo.sv
../../rtl/jtp/sch_jtp_merge.sv
../../rtl/jtp/sch_jtp_accept_queue.sv
../../rtl/jtp/sch_jtp_readout.sv
sch_jtp_formal_pkg.sv
sch_jtp_merge_dut_formal.sv
sch_jtp_merge_formal.sv
sch_jtp_accept_queue_dut_formal.sv
sch_jtp_accept_queue_formal.sv
sch_jtp_readout_dut_formal.sv
sch_jtp_readout_formal.sv
sch_jtp_random_formal.sv
