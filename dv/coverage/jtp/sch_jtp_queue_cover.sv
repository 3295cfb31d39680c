module sch_jtp_queue_cover
  import sch_jtp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic full_o,
    input logic head_valid_o,
    input sch_jtp_accept_t head_o,
    input logic pop_i
);

  accept_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enable_i && full_o);
  head_expires_in_queue :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  head_valid_o && !head_o.expired && !pop_i ##1 head_o.expired);

endmodule

bind sch_jtp_accept_queue sch_jtp_queue_cover u_queue_cover (.*);
