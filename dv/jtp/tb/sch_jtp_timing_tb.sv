module sch_jtp_timing_tb
  import sch_jtp_pkg::*;
#(
    parameter int LINKS = 16,
    localparam sch_jtp_cfg_t Cfg = '{links: LINKS, top_k: 6, out_fifo_depth: 64}
) (
    input logic clk_i,
    input logic rst_ni,

    input logic strobe_i,
    input logic [JTP_BCID_W-1:0] strobe_bcid_i,
    input logic [JTP_EVID_W-1:0] strobe_evid_i,
    input logic accept_i,
    input logic [JTP_BCID_W-1:0] accept_bcid_i,
    input logic [JTP_EVID_W-1:0] accept_evid_i,
    input sch_jtp_global_ctrl_t ctrl_i,

    output logic strobe_o,
    output logic [JTP_XING_W-1:0] crossing_o,
    output logic [JTP_BCID_W-1:0] crossing_bcid_o,
    output sch_jtp_sched_t sched_o,
    output sch_jtp_close_t close_o,
    output logic active_bank_o,
    output logic swap_taken_o,
    output logic busy_o,
    output logic [JTP_QCOUNT_W-1:0] queue_count_o,
    output logic head_valid_o,
    output sch_jtp_accept_t head_o,
    input logic head_pop_i,
    output sch_jtp_events_t events_o
);

  sch_jtp_timing #(
      .CFG(Cfg)
  ) u_timing (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .strobe_i       (strobe_i),
      .strobe_bcid_i  (strobe_bcid_i),
      .strobe_evid_i  (strobe_evid_i),
      .accept_i       (accept_i),
      .accept_bcid_i  (accept_bcid_i),
      .accept_evid_i  (accept_evid_i),
      .ctrl_i         (ctrl_i),
      .strobe_o       (strobe_o),
      .crossing_o     (crossing_o),
      .crossing_bcid_o(crossing_bcid_o),
      .sched_o        (sched_o),
      .close_o        (close_o),
      .active_bank_o  (active_bank_o),
      .swap_taken_o   (swap_taken_o),
      .busy_o         (busy_o),
      .queue_count_o  (queue_count_o),
      .head_valid_o   (head_valid_o),
      .head_o         (head_o),
      .head_pop_i     (head_pop_i),
      .events_o       (events_o)
  );

endmodule
