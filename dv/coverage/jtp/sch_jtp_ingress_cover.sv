module sch_jtp_ingress_cover
  import sch_jtp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable,
    input logic close,
    input logic frame,
    input sch_jtp_row_status_t row_status,
    input logic write_buffer_read,
    input logic quarantined,
    input logic set_forced,
    input logic set_stuck,
    input logic set_score,
    input logic rejoin,
    input logic delay_write,
    input logic ring_refused
);

  second_frame_in_crossing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close && row_status.second_frame);
  missing_row_meets_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close && row_status.missing && frame);
  bcid_mismatch_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close && row_status.bcid_mismatch);
  frame_error_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close && row_status.frame_error);
  read_from_write_buffer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_buffer_read);
  quarantine_on_score :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enable && !quarantined && set_score);
  quarantine_on_stuck :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enable && !quarantined && set_stuck);
  quarantine_forced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enable && !quarantined && set_forced);
  rejoin_after_quarantine :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enable && quarantined && rejoin);
  score_quarantine_meets_rejoin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !quarantined && set_score && rejoin);
  delay_write_at_close :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enable && delay_write && close);
  readout_read_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ring_refused);

endmodule

bind sch_jtp_link_ingress sch_jtp_ingress_cover u_ingress_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enable           (ctrl_i.enable),
    .close            (close),
    .frame            (frame_valid_q),
    .row_status       (row_status),
    .write_buffer_read(proc_hit),
    .quarantined      (state_o.quarantined),
    .set_forced       (set_forced),
    .set_stuck        (set_stuck),
    .set_score        (set_score),
    .rejoin           (rejoin),
    .delay_write      (delay_write_i),
    .ring_refused     (ring_req_i.valid && !ring_grant_o)
);
