module sch_jtp_tower_prep
  import sch_jtp_pkg::*;
#(
    parameter sch_jtp_cfg_t CFG = JTP_CFG_DEFAULT,
    parameter type sched_t = sch_jtp_sched_t,
    parameter type row_t = sch_jtp_row_t,
    parameter type link_state_t = sch_jtp_link_state_t,
    parameter type table_t = sch_jtp_tower_table_t,
    parameter type columns_t = sch_jtp_columns_t,
    localparam int unsigned Links = CFG.links,
    localparam int unsigned Pairs = Links / 2
) (
    input logic clk_i,
    input logic rst_ni,

    input sched_t sched_i,
    input row_t [Links-1:0] rows_i,
    input link_state_t [Links-1:0] link_state_i,
    input table_t [1:0] tables_i,

    output columns_t columns_o
);

  localparam logic [JTP_PAIR_W-1:0] LastPair = JTP_PAIR_W'(Pairs - 1);

  sched_t sched_q;
  logic [Links-1:0] used_q;
  logic [JTP_MAX_LINKS-1:0] zeroed_q;

  row_t [1:0] pair_rows;
  logic [1:0] pair_used;
  sch_jtp_tower_ctrl_t [1:0][JTP_ROWS-1:0] pair_ctrl;
  logic [JTP_MAX_LINKS-1:0] pair_links;
  logic [1:0] link_zero;
  jtp_column_t [1:0] towers;
  logic [1:0][JTP_ROWS-1:0] saturated;
  logic [JTP_MAX_LINKS-1:0] zeroed_links;
  logic [JTP_MAX_LINKS-1:0] inactive_links;

  // rows of a pair arrive in the cycle after its schedule entry, so the entry is delayed to line
  // up with them. the links in use are sampled once, with the first pair, for the crossing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_q <= '0;
      used_q  <= '0;
    end else begin
      sched_q <= sched_i;
      if (sched_i.valid && sched_i.first) begin
        for (int l = 0; l < Links; l++) begin
          used_q[l] <= link_state_i[l].enabled && !link_state_i[l].quarantined &&
              !link_state_i[l].joining;
        end
      end
    end
  end

  // rows, use and tower table of the pair
  always_comb begin
    pair_rows  = '0;
    pair_used  = '0;
    pair_ctrl  = '0;
    pair_links = '0;
    for (int j = 0; j < Pairs; j++) begin
      if (sched_q.pair == JTP_PAIR_W'(j)) begin
        for (int s = 0; s < 2; s++) begin
          pair_rows[s] = rows_i[2*j+s];
          pair_used[s] = used_q[2*j+s];
          pair_ctrl[s] = tables_i[sched_q.bank][2*j+s];
          pair_links[2*j+s] = 1'b1;
        end
      end
    end
  end

  // zeroing, noise cuts and saturation
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      link_zero[s] = !pair_used[s] || (|pair_rows[s].status);
      for (int r = 0; r < JTP_ROWS; r++) begin
        logic keep;
        keep = !link_zero[s] && !pair_ctrl[s][r].mask &&
            pair_rows[s].towers[r] >= pair_ctrl[s][r].noise_cut;
        towers[s][r] = keep ? pair_rows[s].towers[r] : '0;
        saturated[s][r] = keep && pair_rows[s].towers[r] == JTP_TOWER_FULL;
      end
    end
  end

  // link masks of the crossing
  always_comb begin
    zeroed_links = sched_q.first ? '0 : zeroed_q;
    for (int s = 0; s < 2; s++) begin
      for (int l = 0; l < Links; l++) begin
        if (pair_links[l] && l % 2 == s && link_zero[s]) begin
          zeroed_links[l] = 1'b1;
        end
      end
    end
    inactive_links = '0;
    inactive_links[Links-1:0] = ~used_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeroed_q  <= '0;
      columns_o <= '0;
    end else begin
      if (sched_q.valid) begin
        zeroed_q <= zeroed_links;
      end
      columns_o.valid <= sched_q.valid;
      columns_o.first <= sched_q.valid && sched_q.first;
      columns_o.last <= sched_q.valid && sched_q.last;
      columns_o.pair <= sched_q.pair;
      columns_o.crossing <= sched_q.crossing;
      columns_o.bank <= sched_q.bank;
      columns_o.towers <= towers;
      columns_o.saturated <= saturated;
      columns_o.zeroed_links <= zeroed_links;
      columns_o.inactive_links <= inactive_links;
    end
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sched_i.valid && sched_i.first |-> sched_i.pair == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sched_i.valid |-> sched_i.last == (sched_i.pair == LastPair));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sched_i.valid && !sched_i.first |-> sched_q.valid &&
                   sched_q.crossing == sched_i.crossing && sched_q.pair + 1'b1 == sched_i.pair);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sched_i.valid && !sched_i.first |-> sched_q.bank == sched_i.bank);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sched_q.valid |-> 32'(sched_q.pair) < Pairs);

endmodule
