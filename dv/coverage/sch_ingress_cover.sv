module sch_ingress_cover
  import sch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic xing_tick_i,
    input logic close,
    input sch_row_status_t row_status,
    input logic held_extra,
    input logic enabled,
    input logic quarantined,
    input logic set_forced,
    input logic set_stuck,
    input logic set_score,
    input logic rejoin,
    input logic joining,
    input logic join_expired
);

  second_frame_in_crossing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) xing_tick_i && held_extra);
  bcid_mismatch_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close && row_status.bcid_mismatch);
  quarantine_on_score :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enabled && !quarantined && set_score);
  quarantine_on_stuck :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enabled && !quarantined && set_stuck);
  quarantine_forced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enabled && !quarantined && set_forced);
  rejoin_after_clean_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enabled && rejoin);
  joining_ends_by_age :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enabled && joining && join_expired);

endmodule

bind sch_link_ingress sch_ingress_cover u_ingress_cover (.*);
