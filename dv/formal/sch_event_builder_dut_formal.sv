module sch_event_builder_dut_formal
  import sch_pkg::*;
  import sch_formal_pkg::*;
#(
    localparam int unsigned SamplesW = sch_samples_w(SCH_FORMAL_CFG),
    localparam int unsigned Slots = SCH_DERAND_EVENTS,
    localparam int unsigned SlotPtrW = SCH_SLOT_W + 1,
    localparam logic [SCH_DELAY_W:0] SplitNone = (SCH_DELAY_W + 1)'(1 << SCH_DELAY_W)
) (
    input logic clk_i,
    input logic rst_ni,
    input sch_accept_t [SCH_ACCEPT_DEPTH-1:0] queue_entry_i,
    input logic [SCH_ACCEPT_DEPTH-1:0] queue_expired_i,
    input logic [SCH_QPTR_W-1:0] queue_wr_ptr_i,
    output logic [SCH_QPTR_W-1:0] rd_ptr_o,
    input logic [SCH_XING_W-1:0] written_xing_i,
    output sch_ring_req_t ring_req_o,
    input logic ring_gnt_i,
    input logic [SamplesW-1:0] ring_rdata_i,
    input sch_row_status_t ring_rstatus_i,
    input sch_derand_req_t derand_req_i,
    output logic [SamplesW-1:0] derand_rdata_o,
    output logic event_ready_o,
    input logic event_take_i,
    output sch_desc_t event_desc_o,
    input logic [3:0] busy_level_i,
    output logic busy_o,
    output logic head_valid_o,
    output sch_accept_t head_o,
    output logic copying_o,
    output logic [SCH_WIN_W-1:0] copy_row_o,
    output logic [SCH_WIN_W-1:0] copy_final_o,
    output logic fill_valid_o,
    output logic [SCH_SLOT_W-1:0] fill_slot_o,
    output logic [SlotPtrW-1:0] wr_slot_o,
    output logic [SlotPtrW-1:0] rd_slot_o,
    output logic [SlotPtrW-1:0] show_slot_o,
    output sch_desc_t [Slots-1:0] desc_o,
    output logic [Slots-1:0] complete_o
);

  // irregular strobes are left out of the proof, so no queued window is split
  sch_event_builder #(
      .CFG (SCH_FORMAL_CFG),
      .LINK(0)
  ) u_builder (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .queue_entry_i  (queue_entry_i),
      .queue_expired_i(queue_expired_i),
      .queue_split_i  ({SCH_ACCEPT_DEPTH{SplitNone}}),
      .delay_i        ('0),
      .queue_wr_ptr_i (queue_wr_ptr_i),
      .rd_ptr_o       (rd_ptr_o),
      .written_xing_i (written_xing_i),
      .ring_req_o     (ring_req_o),
      .ring_gnt_i     (ring_gnt_i),
      .ring_rdata_i   (ring_rdata_i),
      .ring_rstatus_i (ring_rstatus_i),
      .derand_req_i   (derand_req_i),
      .derand_rdata_o (derand_rdata_o),
      .event_ready_o  (event_ready_o),
      .event_desc_o   (event_desc_o),
      .event_take_i   (event_take_i),
      .busy_level_i   (busy_level_i),
      .busy_o         (busy_o),
      .busy_next_o    (),
      .events_o       ()
  );

  // internal state for the proof
  assign head_valid_o = u_builder.head_valid_q;
  assign head_o = u_builder.head_q;
  // the enum labels are out of reach here, and Idle comes first
  assign copying_o = u_builder.state_q != '0;
  assign copy_row_o = u_builder.copy_row_q;
  assign copy_final_o = u_builder.copy_final_q;
  assign fill_valid_o = u_builder.fill_valid_q;
  assign fill_slot_o = u_builder.fill_slot_q;
  assign wr_slot_o = u_builder.wr_slot_q;
  assign rd_slot_o = u_builder.rd_slot_q;
  assign show_slot_o = u_builder.show_slot_q;
  assign desc_o = u_builder.desc_q;
  assign complete_o = u_builder.complete_q;

endmodule
