../sch_ram_1p.sv
../sch_ram_1r1w.sv
../sch_fifo.sv
../sch_reset_sync.sv
sch_jtp_pkg.sv
sch_jtp_regs.sv
sch_jtp_timing.sv
sch_jtp_accept_queue.sv
sch_jtp_link_ingress.sv
sch_jtp_tower_prep.sv
sch_jtp_window.sv
sch_jtp_merge.sv
sch_jtp_sorter.sv
sch_jtp_record.sv
sch_jtp_readout.sv
sch_jtp_top.sv
