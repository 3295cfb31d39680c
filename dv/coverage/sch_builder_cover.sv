module sch_builder_cover
  import sch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input sch_accept_t head_q,
    input logic head_live,
    input logic head_expired,
    input logic [SCH_XING_W-1:0] head_age,
    input logic slots_full,
    input logic commit_lost,
    input logic commit_copy
);

  window_overwritten :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  commit_lost && !head_expired && !head_q.strobe_error);
  window_expired_in_queue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_lost && head_expired);
  // An entry expires once K - S passes 510 while the newest row is K - 1 - D, so no copy starts
  // older than 509.
  window_at_oldest_reachable_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  commit_copy && head_age == SCH_XING_W'(SCH_RING_REACH - 1));
  derandomizer_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) head_live && slots_full);

endmodule

bind sch_event_builder sch_builder_cover u_builder_cover (.*);
