module sch_jtp_regs_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic psel_i,
    input logic bank_refused,
    input logic delay_refused,
    input logic count_clear,
    input logic count_step,
    input logic sticky_meet,
    input logic arm_meets_swap
);

  logic first_cycle;

  // first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_cycle <= 1'b1;
    end else begin
      first_cycle <= 1'b0;
    end
  end

  access_after_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_cycle && psel_i);
  bank_write_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_refused);
  delay_write_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) delay_refused);
  counter_clear_meets_increment :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_clear && count_step);
  sticky_set_meets_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sticky_meet);
  swap_meets_arm_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arm_meets_swap);

endmodule

bind sch_jtp_regs sch_jtp_regs_cover u_regs_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .psel_i        (psel_i),
    .bank_refused  (respond_q && write_q && !error_q && bank_write_q && !bank_writable[write_bank]),
    .delay_refused (respond_q && write_q && !error_q && delay_change_q && write_link_active),
    .count_clear   (clear_counters),
    .count_step    (count_up != '0),
    .sticky_meet   ((sticky_set & sticky_clear) != '0),
    .arm_meets_swap(arm_write && swap_taken_i)
);
