module sch_regs_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic psel_i,
    input logic coef_write,
    input logic coef_store,
    input logic coef_bank_idle,
    input logic enable,
    input logic delay_refused,
    input logic count_clear,
    input logic count_step,
    input logic sticky_meet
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
  store_refused_bank_in_use :
  cover property (@(posedge clk_i) disable iff (!rst_ni) coef_write && !coef_bank_idle);
  store_while_enabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) coef_store && enable);
  delay_write_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) delay_refused);
  counter_clear_meets_increment :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_clear && count_step);
  sticky_set_meets_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sticky_meet);

endmodule

bind sch_regs sch_regs_cover u_regs_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .psel_i        (psel_i),
    .coef_write    (access && pwrite_i && addr == AddrCoefCmd && write_full),
    .coef_store    (write_ok && addr == AddrCoefCmd && new_cmd.command == CmdStore),
    .coef_bank_idle(sync_status_i.bank_idle[new_cmd.bank]),
    .enable        (gctrl_q.enable),
    .delay_refused (decide && pwrite_i && link_space && link_word == WordLinkCtrl && refused),
    .count_clear   (clear_counters),
    .count_step    (global_count_i != '0 || link_errored_i != '0 || commit_valid_i != '0),
    .sticky_meet   ((sticky_set & sticky_clear) != '0)
);
