../../rtl/sch_pkg.sv
../../rtl/sch_ram_1r1w.sv
../../rtl/sch_fifo.sv
../../rtl/sch_accept_queue.sv
../../rtl/sch_event_builder.sv
../../rtl/sch_scheduler.sv
../../rtl/sch_out_buffer.sv
../../rtl/sch_raw_credit.sv
../../rtl/sch_out_arbiter.sv
sch_formal_pkg.sv
sch_fifo_dut_formal.sv
sch_fifo_formal.sv
sch_accept_queue_dut_formal.sv
sch_accept_queue_formal.sv
sch_event_builder_dut_formal.sv
sch_event_builder_formal.sv
sch_scheduler_dut_formal.sv
sch_scheduler_formal.sv
sch_out_buffer_dut_formal.sv
sch_out_buffer_formal.sv
sch_out_arbiter_dut_formal.sv
sch_out_arbiter_formal.sv
sch_random_formal.sv
