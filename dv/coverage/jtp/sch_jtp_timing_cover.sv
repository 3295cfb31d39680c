module sch_jtp_timing_cover
  import sch_jtp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable,
    input logic strobe,
    input logic accept,
    input logic accept_queued,
    input logic accept_dropped,
    input logic evid_jump,
    input logic strobe_ignored,
    input logic irregular,
    input logic cut,
    input logic swap_now,
    input logic admit_valid,
    input sch_jtp_accept_t admit_entry,
    input logic [JTP_QCOUNT_W-1:0] queue_level,
    input logic head_valid,
    input sch_jtp_close_t close
);

  logic previous_valid;
  logic [JTP_XING_W-1:0] previous_crossing;

  // crossing of the previous admitted accept
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid <= 1'b0;
      previous_crossing <= '0;
    end else if (admit_valid) begin
      previous_valid <= 1'b1;
      previous_crossing <= admit_entry.crossing;
    end
  end

  accept_with_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enable && accept && strobe);
  accept_dropped_on_full_queue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept_dropped);
  two_accepts_one_crossing :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  admit_valid && previous_valid && admit_entry.crossing == previous_crossing);
  accept_expired_on_admission :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admit_valid && admit_entry.expired);
  event_id_jump :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept_queued && evid_jump);
  strobe_after_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) strobe_ignored);
  irregular_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irregular);
  cut_crossing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cut);
  invalid_record_closed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close.valid && !close.record_valid);
  swap_during_traffic :
  cover property (@(posedge clk_i) disable iff (!rst_ni) swap_now && queue_level != '0);
  disable_with_queued_accepts :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !enable && head_valid);

endmodule

bind sch_jtp_timing sch_jtp_timing_cover u_timing_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable        (ctrl_i.enable),
    .strobe        (strobe_q),
    .accept        (accept_q),
    .accept_queued (accept_queued),
    .accept_dropped(accept_dropped),
    .evid_jump     (evid_jump),
    .strobe_ignored(ignored_q),
    .irregular     (irregular),
    .cut           (cut),
    .swap_now      (swap_now),
    .admit_valid   (admit_valid),
    .admit_entry   (admit_entry),
    .queue_level   (queue_count_o),
    .head_valid    (head_valid_o),
    .close         (close_o)
);
