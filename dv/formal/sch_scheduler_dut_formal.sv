module sch_scheduler_dut_formal
  import sch_pkg::*;
  import sch_formal_pkg::*;
#(
    localparam int unsigned Links   = SCH_FORMAL_CFG.links,
    localparam int unsigned Pipes   = SCH_FORMAL_CFG.pipelines,
    localparam int unsigned PipeW   = (Pipes > 1) ? $clog2(Pipes) : 1,
    localparam int unsigned CreditW = SCH_WEIGHT_W + 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Links-1:0] event_ready_i,
    input sch_desc_t [Links-1:0] event_desc_i,
    output logic [Links-1:0] event_take_o,
    input sch_link_state_t [Links-1:0] link_state_i,
    input sch_link_ctrl_t [Links-1:0] link_ctrl_i,
    input logic [Links-1:0][SCH_REC_AW:0] rec_free_i,
    input logic [Links-1:0][SCH_REC_AW-1:0] rec_alloc_ptr_i,
    output logic reserve_valid_o,
    output logic [SCH_LINK_W-1:0] reserve_link_o,
    input logic [Pipes-1:0] feeder_ready_i,
    output logic [Pipes-1:0] grant_valid_o,
    output sch_grant_t [Pipes-1:0] grant_o,
    input logic [Pipes-1:0] feeder_read_i,
    input logic [Pipes-1:0][SCH_LINK_W-1:0] feeder_read_link_i,
    input logic [Pipes-1:0] feeder_done_i,
    input logic [Pipes-1:0][SCH_LINK_W-1:0] feeder_done_link_i,
    input logic [Pipes-1:0] result_done_i,
    input logic [Pipes-1:0][SCH_LINK_W-1:0] result_done_link_i,
    output logic [Links-1:0][1:0] unread_o,
    output logic [Links-1:0] room_o,
    output logic [Links-1:0][1:0] count_o,
    output logic [Links-1:0][3:0] draining_o,
    output logic [Links-1:0][PipeW-1:0] bound_o,
    output logic [Links-1:0][CreditW-1:0] credit_o,
    output logic pick_valid_o,
    output logic [SCH_LINK_W-1:0] pick_link_o,
    output logic [PipeW-1:0] pick_pipe_o
);

  // sequence numbers are not used by the proof
  /* verilator lint_off PINCONNECTEMPTY */
  sch_scheduler #(
      .CFG(SCH_FORMAL_CFG)
  ) u_scheduler (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .event_ready_i     (event_ready_i),
      .event_desc_i      (event_desc_i),
      .event_take_o      (event_take_o),
      .link_state_i      (link_state_i),
      .link_ctrl_i       (link_ctrl_i),
      .rec_free_i        (rec_free_i),
      .rec_alloc_ptr_i   (rec_alloc_ptr_i),
      .reserve_valid_o   (reserve_valid_o),
      .reserve_link_o    (reserve_link_o),
      .reserve_seq_o     (),
      .feeder_ready_i    (feeder_ready_i),
      .grant_valid_o     (grant_valid_o),
      .grant_o           (grant_o),
      .feeder_read_i     (feeder_read_i),
      .feeder_read_link_i(feeder_read_link_i),
      .feeder_done_i     (feeder_done_i),
      .feeder_done_link_i(feeder_done_link_i),
      .result_done_i     (result_done_i),
      .result_done_link_i(result_done_link_i)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // internal state for the proof
  assign unread_o = u_scheduler.unread_q;
  assign room_o = u_scheduler.room_q;
  assign count_o = u_scheduler.count_q;
  assign draining_o = u_scheduler.draining_q;
  assign bound_o = u_scheduler.bound_q;
  assign credit_o = u_scheduler.credit_q;
  assign pick_valid_o = u_scheduler.pick_valid_q;
  assign pick_link_o = u_scheduler.pick_link_q;
  assign pick_pipe_o = u_scheduler.pick_pipe_q;

endmodule
