sch_pkg.sv
sch_ram_1p.sv
sch_ram_1r1w.sv
sch_fifo.sv
sch_reset_sync.sv
sch_regs.sv
sch_trigger_sync.sv
sch_accept_queue.sv
sch_link_ingress.sv
sch_event_builder.sv
sch_scheduler.sv
sch_feeder.sv
sch_filter_pipe.sv
sch_filter_mac.sv
sch_filter_sum.sv
sch_filter_phase.sv
sch_recip.sv
sch_recip_table.sv
sch_filter_quality.sv
sch_filter_energy.sv
sch_coef_store.sv
sch_packer.sv
sch_raw_credit.sv
sch_out_arbiter.sv
sch_out_buffer.sv
sch_top.sv
