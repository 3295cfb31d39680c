module sch_jtp_sorter
  import sch_jtp_pkg::*;
#(
    parameter sch_jtp_cfg_t CFG = JTP_CFG_DEFAULT,
    parameter type candidates_t = sch_jtp_candidates_t,
    parameter type bank_t = sch_jtp_bank_t,
    parameter type result_t = sch_jtp_result_t,
    localparam int unsigned TopK = CFG.top_k
) (
    input logic clk_i,
    input logic rst_ni,

    input candidates_t candidates_i,
    input bank_t [1:0] banks_i,

    output result_t result_o
);

  localparam int unsigned PosW = JTP_COL_W + JTP_ROW_W;
  localparam int unsigned JetKeyW = JTP_S5_W + PosW;
  localparam int unsigned ClusterKeyW = JTP_S3_W + PosW;
  localparam int unsigned HitW = $clog2(JTP_BLOCKS + 1);
  localparam int unsigned MostCandidates = JTP_BLOCKS * (JTP_MAX_LINKS / 2 - JTP_MARGIN);
  localparam int unsigned CountW = $clog2(MostCandidates + 1);
  localparam logic [JTP_MULT_W-1:0] MultFull = '1;
  localparam logic [JTP_TOTAL_W-1:0] TotalFull = '1;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [JTP_XING_W-1:0] crossing;
    logic bank;
    logic [JTP_TOTAL_W-1:0] core_sum;
    logic core_saturated;
    logic [JTP_MAX_LINKS-1:0] zeroed_links;
    logic [JTP_MAX_LINKS-1:0] inactive_links;
  } tag_t;

  // equal energies rank by position, earlier first, so the key holds the energy above the
  // inverted position
  logic [JTP_BLOCKS-1:0][JetKeyW-1:0] jet_key;
  logic [JTP_BLOCKS-1:0][ClusterKeyW-1:0] cluster_key;
  logic [JTP_BLOCKS-1:0][0:0] jet_data;
  logic [JTP_BLOCKS-1:0][1:0] cluster_data;

  always_comb begin
    for (int b = 0; b < JTP_BLOCKS; b++) begin
      jet_key[b] = {
        candidates_i.jets[b].energy, ~{candidates_i.jets[b].column, candidates_i.jets[b].row}
      };
      cluster_key[b] = {
        candidates_i.clusters[b].energy,
        ~{candidates_i.clusters[b].column, candidates_i.clusters[b].row}
      };
      jet_data[b] = candidates_i.jets[b].saturated;
      cluster_data[b] = {candidates_i.clusters[b].isolated, candidates_i.clusters[b].saturated};
    end
  end

  logic [TopK-1:0] jet_list_valid;
  logic [TopK-1:0][JetKeyW-1:0] jet_list_key;
  logic [TopK-1:0][0:0] jet_list_data;
  logic [TopK-1:0] cluster_list_valid;
  logic [TopK-1:0][ClusterKeyW-1:0] cluster_list_key;
  logic [TopK-1:0][1:0] cluster_list_data;

  sch_jtp_merge #(
      .DEPTH (TopK),
      .KEY_W (JetKeyW),
      .DATA_W(1)
  ) u_jets (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (candidates_i.valid),
      .first_i     (candidates_i.first),
      .item_valid_i(candidates_i.jet_valid),
      .key_i       (jet_key),
      .data_i      (jet_data),
      .list_valid_o(jet_list_valid),
      .list_key_o  (jet_list_key),
      .list_data_o (jet_list_data)
  );

  sch_jtp_merge #(
      .DEPTH (TopK),
      .KEY_W (ClusterKeyW),
      .DATA_W(2)
  ) u_clusters (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (candidates_i.valid),
      .first_i     (candidates_i.first),
      .item_valid_i(candidates_i.cluster_valid),
      .key_i       (cluster_key),
      .data_i      (cluster_data),
      .list_valid_o(cluster_list_valid),
      .list_key_o  (cluster_list_key),
      .list_data_o (cluster_list_data)
  );

  // stage 1: threshold hits of every candidate
  tag_t tag_in;
  logic [JTP_THRESHOLDS-1:0][JTP_BLOCKS-1:0] jet_hit;
  logic [JTP_THRESHOLDS-1:0][JTP_BLOCKS-1:0] cluster_hit;

  always_comb begin
    tag_in.valid = candidates_i.valid;
    tag_in.first = candidates_i.first;
    tag_in.last = candidates_i.last;
    tag_in.crossing = candidates_i.crossing;
    tag_in.bank = candidates_i.bank;
    tag_in.core_sum = candidates_i.core_sum;
    tag_in.core_saturated = candidates_i.core_saturated;
    tag_in.zeroed_links = candidates_i.zeroed_links;
    tag_in.inactive_links = candidates_i.inactive_links;
    for (int t = 0; t < JTP_THRESHOLDS; t++) begin
      for (int b = 0; b < JTP_BLOCKS; b++) begin
        jet_hit[t][b] = candidates_i.jet_valid[b] &&
            candidates_i.jets[b].energy >= banks_i[candidates_i.bank].jet_threshold[t];
        cluster_hit[t][b] = candidates_i.cluster_valid[b] &&
            candidates_i.clusters[b].energy >= banks_i[candidates_i.bank].cluster_threshold[t] &&
            (!banks_i[candidates_i.bank].cluster_iso_only[t] || candidates_i.clusters[b].isolated);
      end
    end
  end

  tag_t tag_1q;
  logic [JTP_THRESHOLDS-1:0][JTP_BLOCKS-1:0] jet_hit_1q;
  logic [JTP_THRESHOLDS-1:0][JTP_BLOCKS-1:0] cluster_hit_1q;
  logic [JTP_BLOCKS-1:0] jet_valid_1q;
  logic [JTP_BLOCKS-1:0] cluster_valid_1q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_1q <= '0;
      jet_hit_1q <= '0;
      cluster_hit_1q <= '0;
      jet_valid_1q <= '0;
      cluster_valid_1q <= '0;
    end else begin
      tag_1q <= tag_in;
      jet_hit_1q <= jet_hit;
      cluster_hit_1q <= cluster_hit;
      jet_valid_1q <= candidates_i.valid ? candidates_i.jet_valid : '0;
      cluster_valid_1q <= candidates_i.valid ? candidates_i.cluster_valid : '0;
    end
  end

  // stage 2: counts of the pair
  function automatic logic [HitW-1:0] count_ones(logic [JTP_BLOCKS-1:0] bits);
    logic [HitW-1:0] count;
    count = '0;
    for (int b = 0; b < JTP_BLOCKS; b++) begin
      count += HitW'(bits[b]);
    end
    return count;
  endfunction

  tag_t tag_2q;
  logic [JTP_THRESHOLDS-1:0][HitW-1:0] jet_hits_2q;
  logic [JTP_THRESHOLDS-1:0][HitW-1:0] cluster_hits_2q;
  logic [HitW-1:0] jets_2q;
  logic [HitW-1:0] clusters_2q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_2q <= '0;
      jet_hits_2q <= '0;
      cluster_hits_2q <= '0;
      jets_2q <= '0;
      clusters_2q <= '0;
    end else begin
      tag_2q <= tag_1q;
      for (int t = 0; t < JTP_THRESHOLDS; t++) begin
        jet_hits_2q[t] <= count_ones(jet_hit_1q[t]);
        cluster_hits_2q[t] <= count_ones(cluster_hit_1q[t]);
      end
      jets_2q <= count_ones(jet_valid_1q);
      clusters_2q <= count_ones(cluster_valid_1q);
    end
  end

  // stage 3: running counts and total, in step with the merge
  function automatic logic [JTP_MULT_W-1:0] add_saturating(logic [JTP_MULT_W-1:0] count,
                                                           logic [HitW-1:0] hits);
    logic [JTP_MULT_W:0] sum;
    sum = {1'b0, count} + (JTP_MULT_W + 1)'(hits);
    return sum[JTP_MULT_W] ? MultFull : sum[JTP_MULT_W-1:0];
  endfunction

  logic done_q;
  logic [JTP_XING_W-1:0] crossing_q;
  logic bank_q;
  logic [JTP_THRESHOLDS-1:0][JTP_MULT_W-1:0] jet_mult_q;
  logic [JTP_THRESHOLDS-1:0][JTP_MULT_W-1:0] cluster_mult_q;
  logic [CountW-1:0] jets_q;
  logic [CountW-1:0] clusters_q;
  logic [JTP_TOTAL_W:0] total_q;
  logic saturated_q;
  logic [JTP_MAX_LINKS-1:0] zeroed_q;
  logic [JTP_MAX_LINKS-1:0] inactive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      crossing_q <= '0;
      bank_q <= 1'b0;
      jet_mult_q <= '0;
      cluster_mult_q <= '0;
      jets_q <= '0;
      clusters_q <= '0;
      total_q <= '0;
      saturated_q <= 1'b0;
      zeroed_q <= '0;
      inactive_q <= '0;
    end else begin
      done_q <= tag_2q.valid && tag_2q.last;
      if (tag_2q.valid) begin
        crossing_q <= tag_2q.crossing;
        bank_q <= tag_2q.bank;
        zeroed_q <= tag_2q.zeroed_links;
        inactive_q <= tag_2q.inactive_links;
        for (int t = 0; t < JTP_THRESHOLDS; t++) begin
          jet_mult_q[t] <= add_saturating(tag_2q.first ? '0 : jet_mult_q[t], jet_hits_2q[t]);
          cluster_mult_q[t] <= add_saturating(
              tag_2q.first ? '0 : cluster_mult_q[t], cluster_hits_2q[t]
          );
        end
        jets_q <= (tag_2q.first ? '0 : jets_q) + CountW'(jets_2q);
        clusters_q <= (tag_2q.first ? '0 : clusters_q) + CountW'(clusters_2q);
        total_q <= (tag_2q.first ? '0 : total_q) + (JTP_TOTAL_W + 1)'(tag_2q.core_sum);
        saturated_q <= (!tag_2q.first && saturated_q) || tag_2q.core_saturated;
      end
    end
  end

  // result of the crossing, held until the next group merges
  always_comb begin
    result_o = '0;
    result_o.valid = done_q;
    result_o.crossing = crossing_q;
    result_o.bank = bank_q;
    for (int s = 0; s < TopK; s++) begin
      if (jet_list_valid[s]) begin
        {result_o.jets[s].energy, result_o.jets[s].column, result_o.jets[s].row} = {
          jet_list_key[s][JetKeyW-1-:JTP_S5_W], ~jet_list_key[s][PosW-1:0]
        };
        result_o.jets[s].saturated = jet_list_data[s][0];
      end
      if (cluster_list_valid[s]) begin
        {result_o.clusters[s].energy, result_o.clusters[s].column, result_o.clusters[s].row} = {
          cluster_list_key[s][ClusterKeyW-1-:JTP_S3_W], ~cluster_list_key[s][PosW-1:0]
        };
        {result_o.clusters[s].isolated, result_o.clusters[s].saturated} = cluster_list_data[s];
      end
    end
    result_o.jet_mult = jet_mult_q;
    result_o.cluster_mult = cluster_mult_q;
    result_o.total = saturated_q ? TotalFull : total_q[JTP_TOTAL_W-1:0];
    result_o.jet_overflow = jets_q > CountW'(TopK);
    result_o.cluster_overflow = clusters_q > CountW'(TopK);
    result_o.zeroed_links = zeroed_q;
    result_o.inactive_links = inactive_q;
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tag_2q.valid && !tag_2q.first |-> tag_2q.crossing == crossing_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !total_q[JTP_TOTAL_W]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |=> !done_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   candidates_i.valid && !candidates_i.first |-> tag_1q.valid &&
                   !tag_1q.last && tag_1q.crossing == candidates_i.crossing);

  initial begin
    assert (TopK >= 4 && TopK <= JTP_MAX_TOP_K);
  end

endmodule
