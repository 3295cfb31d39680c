module sch_jtp_window
  import sch_jtp_pkg::*;
#(
    parameter sch_jtp_cfg_t CFG = JTP_CFG_DEFAULT,
    parameter type columns_t = sch_jtp_columns_t,
    parameter type bank_t = sch_jtp_bank_t,
    parameter type candidates_t = sch_jtp_candidates_t,
    localparam int unsigned Links = CFG.links,
    localparam int unsigned Pairs = Links / 2
) (
    input logic clk_i,
    input logic rst_ni,

    input columns_t columns_i,
    input bank_t [1:0] banks_i,

    output candidates_t candidates_o
);

  // sum widths, none of which can wrap
  localparam int unsigned V3W = JTP_TOWER_W + 2;
  localparam int unsigned D2W = JTP_TOWER_W + 1;
  localparam int unsigned V5W = JTP_TOWER_W + 3;
  localparam int unsigned CoreHalfW = JTP_TOWER_W + 2;
  localparam int unsigned ColumnSumW = JTP_TOWER_W + 3;
  localparam int unsigned PairSumW = JTP_TOWER_W + 4;
  localparam int unsigned FactorW = JTP_ISO_FRACTION_W + 1;
  localparam int unsigned ProductW = JTP_S3_W + FactorW;
  localparam int unsigned IsoW = ProductW + 1;

  // window columns w0 to w5 are columns 2j-2 to 2j+3 of core pair j
  localparam int unsigned Cols = 6;

  localparam logic [JTP_S3_W-1:0] E3Full = '1;
  localparam logic [JTP_S5_W-1:0] E5Full = '1;

  typedef logic [JTP_TOWER_W-1:0] tower_t;
  typedef logic [V3W-1:0] v3_t;
  typedef logic [D2W-1:0] d2_t;
  typedef logic [V5W-1:0] v5_t;
  typedef logic [JTP_S3_W-1:0] s3_t;
  typedef logic [JTP_S5_W-1:0] s5_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [JTP_PAIR_W-1:0] pair;
    logic [JTP_XING_W-1:0] crossing;
    logic bank;
    logic [JTP_MAX_LINKS-1:0] zeroed_links;
    logic [JTP_MAX_LINKS-1:0] inactive_links;
  } tag_t;

  typedef struct packed {
    logic valid;
    logic [3:0] select;
    logic saturated;
    logic [JTP_COL_W-1:0] column;
    logic [JTP_ROW_W-1:0] row;
    s3_t energy;
    s3_t s3;
  } block_cluster_t;

  // neighbours 0 to 3 come before the centre in position order, 4 to 7 after it
  localparam int NeighbourColumn[8] = '{-1, -1, -1, 0, 0, 1, 1, 1};
  localparam int NeighbourRow[8] = '{-1, 0, 1, -1, 1, -1, 0, 1};

  // a neighbour that comes first in position order must be beaten, a later one only matched
  function automatic logic beats(tower_t value, tower_t neighbour, int n);
    if (n < 4) begin
      return value > neighbour;
    end
    return value >= neighbour;
  endfunction

  function automatic logic [JTP_ROW_W-1:0] block_row(int b, int k);
    return JTP_ROW_W'(JTP_MARGIN + 2 * b + k % 2);
  endfunction

  function automatic logic [JTP_COL_W-1:0] block_column(logic [JTP_PAIR_W-1:0] pair, int k);
    return {pair, k >= 2};
  endfunction

  // stage a: vertical sums of the new pair, into the column history
  tag_t [2:0] tag_q;
  tower_t [Cols-1:1][JTP_ROWS-2:1] tower_q;
  v3_t [Cols-1:0][JTP_ROWS-2:1] v3_q;
  d2_t [Cols-1:0][JTP_ROWS-3:2] d2_q;
  logic [Cols-1:0][JTP_ROWS-2:1] sat3_q;
  logic [Cols-1:0][JTP_ROWS-3:2] sat5_q;
  d2_t [Cols-1:2][3:0] core_part_q;
  logic [Cols-1:2] core_sat_q;

  tag_t tag_in;
  v3_t [1:0][JTP_ROWS-2:1] v3_in;
  d2_t [1:0][JTP_ROWS-3:2] d2_in;
  logic [1:0][JTP_ROWS-2:1] sat3_in;
  logic [1:0][JTP_ROWS-3:2] sat5_in;
  d2_t [1:0][3:0] core_part_in;
  logic [1:0] core_sat_in;

  always_comb begin
    tag_in.valid = columns_i.valid;
    tag_in.first = columns_i.first;
    tag_in.last = columns_i.last;
    tag_in.pair = columns_i.pair;
    tag_in.crossing = columns_i.crossing;
    tag_in.bank = columns_i.bank;
    tag_in.zeroed_links = columns_i.zeroed_links;
    tag_in.inactive_links = columns_i.inactive_links;
    for (int s = 0; s < 2; s++) begin
      for (int r = 1; r <= JTP_ROWS - 2; r++) begin
        v3_in[s][r] = V3W'(columns_i.towers[s][r-1]) + V3W'(columns_i.towers[s][r]) +
            V3W'(columns_i.towers[s][r+1]);
        sat3_in[s][r] = |columns_i.saturated[s][r+1-:3];
      end
      for (int r = JTP_MARGIN; r < JTP_ROWS - JTP_MARGIN; r++) begin
        d2_in[s][r]   = D2W'(columns_i.towers[s][r-2]) + D2W'(columns_i.towers[s][r+2]);
        sat5_in[s][r] = |columns_i.saturated[s][r+2-:5];
      end
      for (int k = 0; k < 4; k++) begin
        core_part_in[s][k] = D2W'(columns_i.towers[s][JTP_MARGIN+2*k]) +
            D2W'(columns_i.towers[s][JTP_MARGIN+2*k+1]);
      end
      core_sat_in[s] = |columns_i.saturated[s][JTP_ROWS-JTP_MARGIN-1:JTP_MARGIN];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_in, tag_q[2:1]};
    end
  end

  always_ff @(posedge clk_i) begin
    tower_q[1]   <= tower_q[3];
    tower_q[3:2] <= tower_q[5:4];
    for (int s = 0; s < 2; s++) begin
      tower_q[4+s] <= columns_i.towers[s][JTP_ROWS-2:1];
    end
    v3_q <= {v3_in, v3_q[Cols-1:2]};
    d2_q <= {d2_in, d2_q[Cols-1:2]};
    sat3_q <= {sat3_in, sat3_q[Cols-1:2]};
    sat5_q <= {sat5_in, sat5_q[Cols-1:2]};
    core_part_q <= {core_part_in, core_part_q[Cols-1:4]};
    core_sat_q <= {core_sat_in, core_sat_q[Cols-1:4]};
  end

  // stage b: horizontal 3x3 sums, 5x5 column sums, tower order and the cluster test
  logic window_ok;
  tag_t tag_b;
  logic [JTP_TOWER_W-1:0] cluster_seed;
  s3_t [4:1][JTP_ROWS-2:1] s3_b;
  logic [4:1][JTP_ROWS-2:1] sat3_b;
  v5_t [Cols-1:0][JTP_ROWS-3:2] v5_b;
  logic [3:2][JTP_ROWS-3:2] sat5_b;
  logic [3:2][JTP_ROWS-3:2][7:0] tower_beats_b;
  logic [3:2][JTP_ROWS-3:2] cluster_b;
  logic [3:2][1:0][CoreHalfW-1:0] core_half_b;

  // pairs of the window must be consecutive pairs of one crossing, so a crossing cut short
  // never lends its columns to the next one
  assign window_ok = tag_q[0].valid && tag_q[1].valid && tag_q[2].valid &&
      tag_q[0].crossing == tag_q[1].crossing && tag_q[1].crossing == tag_q[2].crossing &&
      {1'b0, tag_q[0].pair} + 1'b1 == {1'b0, tag_q[1].pair} &&
      {1'b0, tag_q[1].pair} + 1'b1 == {1'b0, tag_q[2].pair};

  always_comb begin
    tag_b = tag_q[2];
    tag_b.valid = window_ok;
    tag_b.first = tag_q[0].first;
    tag_b.last = tag_q[2].last;
    tag_b.pair = tag_q[1].pair;
  end

  assign cluster_seed = (banks_i[tag_b.bank].cluster_seed == '0) ? JTP_TOWER_W'(1) :
      banks_i[tag_b.bank].cluster_seed;

  always_comb begin
    for (int c = 1; c <= 4; c++) begin
      for (int r = 1; r <= JTP_ROWS - 2; r++) begin
        s3_b[c][r]   = JTP_S3_W'(v3_q[c-1][r]) + JTP_S3_W'(v3_q[c][r]) + JTP_S3_W'(v3_q[c+1][r]);
        sat3_b[c][r] = sat3_q[c-1][r] || sat3_q[c][r] || sat3_q[c+1][r];
      end
    end
    for (int c = 0; c < Cols; c++) begin
      for (int r = JTP_MARGIN; r < JTP_ROWS - JTP_MARGIN; r++) begin
        v5_b[c][r] = V5W'(v3_q[c][r]) + V5W'(d2_q[c][r]);
      end
    end
    for (int c = 2; c <= 3; c++) begin
      for (int r = JTP_MARGIN; r < JTP_ROWS - JTP_MARGIN; r++) begin
        sat5_b[c][r] = |{sat5_q[c-2][r], sat5_q[c-1][r], sat5_q[c][r], sat5_q[c+1][r],
                         sat5_q[c+2][r]};
        for (int n = 0; n < 8; n++) begin
          tower_beats_b[c][r][n] =
              beats(tower_q[c][r], tower_q[c+NeighbourColumn[n]][r+NeighbourRow[n]], n);
        end
        cluster_b[c][r] = &tower_beats_b[c][r] && tower_q[c][r] >= cluster_seed;
      end
      core_half_b[c][0] = CoreHalfW'(core_part_q[c][0]) + CoreHalfW'(core_part_q[c][1]);
      core_half_b[c][1] = CoreHalfW'(core_part_q[c][2]) + CoreHalfW'(core_part_q[c][3]);
    end
  end

  tag_t tag_bq;
  s3_t [4:1][JTP_ROWS-2:1] s3_bq;
  logic [4:1][JTP_ROWS-2:1] sat3_bq;
  v5_t [Cols-1:0][JTP_ROWS-3:2] v5_bq;
  logic [3:2][JTP_ROWS-3:2] sat5_bq;
  // the cluster test's tower order is also the tie-break of equal E3 values, so it is carried to
  // stage c as one bit a neighbour instead of the towers themselves
  logic [3:2][JTP_ROWS-3:2][7:0] tower_beats_bq;
  logic [3:2][JTP_ROWS-3:2] cluster_bq;
  logic [3:2][1:0][CoreHalfW-1:0] core_half_bq;
  logic core_sat_bq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_bq <= '0;
    end else begin
      tag_bq <= tag_b;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_bq <= s3_b;
    sat3_bq <= sat3_b;
    v5_bq <= v5_b;
    sat5_bq <= sat5_b;
    tower_beats_bq <= tower_beats_b;
    cluster_bq <= cluster_b;
    core_half_bq <= core_half_b;
    core_sat_bq <= core_sat_q[2] || core_sat_q[3];
  end

  // stage c: jet test on (E3, S3, T), cluster of each block, partial 5x5 sums
  s3_t [4:1][JTP_ROWS-2:1] e3_c;
  // (E3, S3) is compared as (saturated bit, S3), which orders the same because an unsaturated
  // S3 never reaches the full-scale E3, and it drops the clamp from the compare path
  logic [4:1][JTP_ROWS-2:1][JTP_S3_W:0] jet_key_c;
  logic [3:2][JTP_ROWS-3:2] jet_max_c;
  s5_t [3:2][JTP_ROWS-3:2] left_c;
  s5_t [3:2][JTP_ROWS-3:2] right_c;
  block_cluster_t [JTP_BLOCKS-1:0] cluster_c;
  logic [3:2][ColumnSumW-1:0] column_sum_c;

  always_comb begin
    for (int c = 1; c <= 4; c++) begin
      for (int r = 1; r <= JTP_ROWS - 2; r++) begin
        e3_c[c][r] = sat3_bq[c][r] ? E3Full : s3_bq[c][r];
        jet_key_c[c][r] = {sat3_bq[c][r], s3_bq[c][r]};
      end
    end
    for (int c = 2; c <= 3; c++) begin
      for (int r = JTP_MARGIN; r < JTP_ROWS - JTP_MARGIN; r++) begin
        logic local_max;
        local_max = 1'b1;
        for (int n = 0; n < 8; n++) begin
          logic [JTP_S3_W:0] neighbour;
          neighbour = jet_key_c[c+NeighbourColumn[n]][r+NeighbourRow[n]];
          local_max &= jet_key_c[c][r] > neighbour ||
              (jet_key_c[c][r] == neighbour && tower_beats_bq[c][r][n]);
        end
        jet_max_c[c][r] = local_max;
        left_c[c][r] = JTP_S5_W'(v5_bq[c-2][r]) + JTP_S5_W'(v5_bq[c-1][r]) + JTP_S5_W'(v5_bq[c][r]);
        right_c[c][r] = JTP_S5_W'(v5_bq[c+1][r]) + JTP_S5_W'(v5_bq[c+2][r]);
      end
      column_sum_c[c] = ColumnSumW'(core_half_bq[c][0]) + ColumnSumW'(core_half_bq[c][1]);
    end
  end

  // two maxima are never neighbours, so a block holds at most one cluster
  always_comb begin
    for (int b = 0; b < JTP_BLOCKS; b++) begin
      cluster_c[b] = '0;
      for (int k = 0; k < 4; k++) begin
        int c;
        int r;
        c = 2 + k / 2;
        r = JTP_MARGIN + 2 * b + k % 2;
        cluster_c[b].select[k] = cluster_bq[c][r];
        if (cluster_bq[c][r]) begin
          cluster_c[b].valid = 1'b1;
          cluster_c[b].saturated |= sat3_bq[c][r];
          cluster_c[b].column |= block_column(tag_bq.pair, k);
          cluster_c[b].row |= block_row(b, k);
          cluster_c[b].energy |= e3_c[c][r];
          cluster_c[b].s3 |= s3_bq[c][r];
        end
      end
    end
  end

  tag_t tag_cq;
  logic [3:2][JTP_ROWS-3:2] jet_max_cq;
  s5_t [3:2][JTP_ROWS-3:2] left_cq;
  s5_t [3:2][JTP_ROWS-3:2] right_cq;
  logic [3:2][JTP_ROWS-3:2] sat5_cq;
  block_cluster_t [JTP_BLOCKS-1:0] cluster_cq;
  logic [3:2][ColumnSumW-1:0] column_sum_cq;
  logic core_sat_cq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_cq <= '0;
    end else begin
      tag_cq <= tag_bq;
    end
  end

  always_ff @(posedge clk_i) begin
    jet_max_cq <= jet_max_c;
    left_cq <= left_c;
    right_cq <= right_c;
    sat5_cq <= sat5_bq;
    cluster_cq <= cluster_c;
    column_sum_cq <= column_sum_c;
    core_sat_cq <= core_sat_bq;
  end

  // stage d: 5x5 sums, isolation product, core sum of the pair
  logic [FactorW-1:0] iso_factor;
  s5_t [3:2][JTP_ROWS-3:2] s5_d;
  logic [JTP_BLOCKS-1:0][ProductW-1:0] product_d;

  // 16 (S5 - S3) <= f S3 + 16 o is taken as 16 S5 <= (16 + f) S3 + 16 o, which needs no
  // subtraction because S5 >= S3
  assign iso_factor = FactorW'(banks_i[tag_cq.bank].iso_fraction) + FactorW'(16);

  always_comb begin
    for (int c = 2; c <= 3; c++) begin
      for (int r = JTP_MARGIN; r < JTP_ROWS - JTP_MARGIN; r++) begin
        s5_d[c][r] = left_cq[c][r] + right_cq[c][r];
      end
    end
    for (int b = 0; b < JTP_BLOCKS; b++) begin
      product_d[b] = ProductW'(cluster_cq[b].s3) * ProductW'(iso_factor);
    end
  end

  tag_t tag_dq;
  logic [3:2][JTP_ROWS-3:2] jet_max_dq;
  s5_t [3:2][JTP_ROWS-3:2] s5_dq;
  logic [3:2][JTP_ROWS-3:2] sat5_dq;
  block_cluster_t [JTP_BLOCKS-1:0] cluster_dq;
  logic [JTP_BLOCKS-1:0][ProductW-1:0] product_dq;
  logic [PairSumW-1:0] core_sum_dq;
  logic core_sat_dq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_dq <= '0;
    end else begin
      tag_dq <= tag_cq;
    end
  end

  always_ff @(posedge clk_i) begin
    jet_max_dq <= jet_max_cq;
    s5_dq <= s5_d;
    sat5_dq <= sat5_cq;
    cluster_dq <= cluster_cq;
    product_dq <= product_d;
    core_sum_dq <= PairSumW'(column_sum_cq[2]) + PairSumW'(column_sum_cq[3]);
    core_sat_dq <= core_sat_cq;
  end

  // stage e: jet seed and the jet of each block, isolation bound of each cluster
  s5_t jet_seed;
  logic [JTP_BLOCKS-1:0] jet_valid_e;
  sch_jtp_jet_t [JTP_BLOCKS-1:0] jet_e;
  s5_t [JTP_BLOCKS-1:0] cluster_s5_e;
  logic [JTP_BLOCKS-1:0][IsoW-1:0] iso_bound_e;

  assign jet_seed = (banks_i[tag_dq.bank].jet_seed == '0) ? JTP_S5_W'(1) :
      banks_i[tag_dq.bank].jet_seed;

  always_comb begin
    for (int b = 0; b < JTP_BLOCKS; b++) begin
      jet_valid_e[b] = 1'b0;
      jet_e[b] = '0;
      cluster_s5_e[b] = '0;
      for (int k = 0; k < 4; k++) begin
        int  c;
        int  r;
        s5_t e5;
        c  = 2 + k / 2;
        r  = JTP_MARGIN + 2 * b + k % 2;
        e5 = sat5_dq[c][r] ? E5Full : s5_dq[c][r];
        if (jet_max_dq[c][r] && e5 >= jet_seed) begin
          jet_valid_e[b] = 1'b1;
          jet_e[b].saturated |= sat5_dq[c][r];
          jet_e[b].column |= block_column(tag_dq.pair, k);
          jet_e[b].row |= block_row(b, k);
          jet_e[b].energy |= e5;
        end
        if (cluster_dq[b].select[k]) begin
          cluster_s5_e[b] |= s5_dq[c][r];
        end
      end
      iso_bound_e[b] = IsoW'(product_dq[b]) + (IsoW'(banks_i[tag_dq.bank].iso_offset) << 4);
    end
  end

  tag_t tag_eq;
  logic [JTP_BLOCKS-1:0] jet_valid_eq;
  sch_jtp_jet_t [JTP_BLOCKS-1:0] jet_eq;
  block_cluster_t [JTP_BLOCKS-1:0] cluster_eq;
  s5_t [JTP_BLOCKS-1:0] cluster_s5_eq;
  logic [JTP_BLOCKS-1:0][IsoW-1:0] iso_bound_eq;
  logic [PairSumW-1:0] core_sum_eq;
  logic core_sat_eq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_eq <= '0;
    end else begin
      tag_eq <= tag_dq;
    end
  end

  always_ff @(posedge clk_i) begin
    jet_valid_eq <= jet_valid_e;
    jet_eq <= jet_e;
    cluster_eq <= cluster_dq;
    cluster_s5_eq <= cluster_s5_e;
    iso_bound_eq <= iso_bound_e;
    core_sum_eq <= core_sum_dq;
    core_sat_eq <= core_sat_dq;
  end

  // stage f: isolation and the candidates of the pair
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidates_o <= '0;
    end else begin
      candidates_o.valid <= tag_eq.valid;
      candidates_o.first <= tag_eq.valid && tag_eq.first;
      candidates_o.last <= tag_eq.valid && tag_eq.last;
      candidates_o.crossing <= tag_eq.crossing;
      candidates_o.bank <= tag_eq.bank;
      candidates_o.zeroed_links <= tag_eq.zeroed_links;
      candidates_o.inactive_links <= tag_eq.inactive_links;
      candidates_o.core_sum <= JTP_TOTAL_W'(core_sum_eq);
      candidates_o.core_saturated <= core_sat_eq;
      for (int b = 0; b < JTP_BLOCKS; b++) begin
        candidates_o.jet_valid[b] <= tag_eq.valid && jet_valid_eq[b];
        candidates_o.jets[b] <= jet_eq[b];
        candidates_o.cluster_valid[b] <= tag_eq.valid && cluster_eq[b].valid;
        candidates_o.clusters[b].saturated <= cluster_eq[b].saturated;
        candidates_o.clusters[b].isolated <= cluster_eq[b].valid &&
            (IsoW'(cluster_s5_eq[b]) << 4) <= iso_bound_eq[b];
        candidates_o.clusters[b].column <= cluster_eq[b].column;
        candidates_o.clusters[b].row <= cluster_eq[b].row;
        candidates_o.clusters[b].energy <= cluster_eq[b].energy;
      end
    end
  end

  // assertions
  initial begin
    assert (9 * int'(JTP_TOWER_FULL) < int'(E3Full));
  end

  for (genvar b = 0; b < JTP_BLOCKS; b++) begin : g_block_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) tag_bq.valid |-> $onehot0(
        {
          cluster_bq[2][JTP_MARGIN+2*b],
          cluster_bq[2][JTP_MARGIN+2*b+1],
          cluster_bq[3][JTP_MARGIN+2*b],
          cluster_bq[3][JTP_MARGIN+2*b+1]
        }
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni) tag_cq.valid |-> $onehot0(
        {
          jet_max_cq[2][JTP_MARGIN+2*b],
          jet_max_cq[2][JTP_MARGIN+2*b+1],
          jet_max_cq[3][JTP_MARGIN+2*b],
          jet_max_cq[3][JTP_MARGIN+2*b+1]
        }
    ));
  end

  // a jet's E3 is never below a neighbour's, and no two jets of the pair touch
  for (genvar c = 2; c <= 3; c++) begin : g_jet_column_checks
    for (genvar r = JTP_MARGIN; r < JTP_ROWS - JTP_MARGIN; r++) begin : g_jet_row_checks
      for (genvar n = 0; n < 8; n++) begin : g_neighbour_checks
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         tag_bq.valid && jet_max_c[c][r] |->
                         e3_c[c][r] >= e3_c[c+NeighbourColumn[n]][r+NeighbourRow[n]]);
      end
      if (r + 1 < JTP_ROWS - JTP_MARGIN) begin : g_below_checks
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         tag_cq.valid |-> !(jet_max_cq[c][r] && jet_max_cq[c][r+1]));
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         tag_cq.valid |-> !(jet_max_cq[c][r] && jet_max_cq[5-c][r+1]));
      end
    end
  end

  for (genvar r = JTP_MARGIN; r < JTP_ROWS - JTP_MARGIN; r++) begin : g_jet_beside_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     tag_cq.valid |-> !(jet_max_cq[2][r] && jet_max_cq[3][r]));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   columns_i.valid && !columns_i.first |-> tag_q[2].valid &&
                   tag_q[2].crossing == columns_i.crossing &&
                   tag_q[2].pair + 1'b1 == columns_i.pair);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   columns_i.valid |-> columns_i.first == (columns_i.pair == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tag_eq.valid |-> tag_eq.first == (tag_eq.pair == JTP_PAIR_W'(1)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tag_eq.valid |-> tag_eq.last == (tag_eq.pair == JTP_PAIR_W'(Pairs - 2)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   candidates_o.valid && !candidates_o.first |-> $past(
      candidates_o.valid
  ) && $past(
      candidates_o.crossing
  ) == candidates_o.crossing && !$past(
      candidates_o.last
  ));

endmodule
