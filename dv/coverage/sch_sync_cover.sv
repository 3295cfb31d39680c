module sch_sync_cover
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    localparam int unsigned Links = CFG.links
) (
    input logic clk_i,
    input logic rst_ni,
    input logic strobe_i,
    input logic accept_i,
    input sch_global_ctrl_t gctrl_qq,
    input logic accept_queued,
    input logic accept_dropped,
    input logic evid_jump,
    input logic swap_now,
    input logic strobe_irregular,
    input logic admit_valid,
    input sch_accept_t push_entry,
    input sch_link_state_t [Links-1:0] admit_state,
    input logic [Links-1:0] admit_live,
    input logic queue_busy
);

  logic previous_valid;
  logic [SCH_XING_W-1:0] previous_start;
  logic [Links-1:0] joining_links;

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      joining_links[l] = admit_state[l].active && admit_state[l].joining;
    end
  end

  // window start of the previous event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid <= 1'b0;
      previous_start <= '0;
    end else if (admit_valid) begin
      previous_valid <= 1'b1;
      previous_start <= push_entry.start;
    end
  end

  accepts_on_adjacent_crossings :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  admit_valid && previous_valid && push_entry.start == previous_start + 1'b1);
  accept_with_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept_i && strobe_i && gctrl_qq.enable);
  accept_on_full_queue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept_dropped);
  queue_busy_level :
  cover property (@(posedge clk_i) disable iff (!rst_ni) queue_busy && gctrl_qq.enable);
  event_id_jump :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept_queued && evid_jump);
  bank_swap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) swap_now);
  irregular_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) strobe_irregular);
  window_before_irregular_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admit_valid && push_entry.strobe_error);
  joining_link_left_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  admit_valid && |(joining_links & ~admit_live));
  joining_link_live :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  admit_valid && |(joining_links & admit_live));

endmodule

bind sch_trigger_sync sch_sync_cover #(.CFG(CFG)) u_sync_cover (.*);
