module sch_jtp_merge #(
    parameter int unsigned DEPTH = 6,
    parameter int unsigned KEY_W = 23,
    parameter int unsigned DATA_W = 1,
    localparam int unsigned New = 4,
    localparam int unsigned RankW = $clog2(New)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    input logic first_i,
    input logic [New-1:0] item_valid_i,
    input logic [New-1:0][KEY_W-1:0] key_i,
    input logic [New-1:0][DATA_W-1:0] data_i,

    output logic [DEPTH-1:0] list_valid_o,
    output logic [DEPTH-1:0][KEY_W-1:0] list_key_o,
    output logic [DEPTH-1:0][DATA_W-1:0] list_data_o
);

  // larger keys rank higher and keys of valid items are distinct. empty items rank below valid
  // ones and keep their index order among themselves, so the ranks of a group are a permutation
  // and each slot takes exactly one item

  typedef struct packed {
    logic valid;
    logic [KEY_W-1:0] key;
    logic [DATA_W-1:0] data;
  } item_t;

  // stage 1: rank of each new item among the new items
  item_t [New-1:0] item;
  logic [New-1:0][RankW-1:0] rank;

  always_comb begin
    for (int i = 0; i < New; i++) begin
      item[i].valid = item_valid_i[i];
      item[i].key   = item_valid_i[i] ? key_i[i] : '0;
      item[i].data  = item_valid_i[i] ? data_i[i] : '0;
    end
    rank = '0;
    for (int i = 0; i < New; i++) begin
      for (int k = i + 1; k < New; k++) begin
        if (item[k].valid && (!item[i].valid || item[k].key > item[i].key)) begin
          rank[i] += 1'b1;
        end else begin
          rank[k] += 1'b1;
        end
      end
    end
  end

  logic valid_1q;
  logic first_1q;
  item_t [New-1:0] item_1q;
  logic [New-1:0][RankW-1:0] rank_1q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1q <= 1'b0;
      first_1q <= 1'b0;
    end else begin
      valid_1q <= valid_i;
      first_1q <= first_i;
    end
  end

  always_ff @(posedge clk_i) begin
    item_1q <= item;
    rank_1q <= rank;
  end

  // stage 2: new items in rank order
  item_t [New-1:0] sorted;

  always_comb begin
    sorted = '0;
    for (int s = 0; s < New; s++) begin
      for (int i = 0; i < New; i++) begin
        if (rank_1q[i] == RankW'(s)) begin
          sorted[s] |= item_1q[i];
        end
      end
    end
  end

  logic valid_2q;
  logic first_2q;
  item_t [New-1:0] sorted_2q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_2q <= 1'b0;
      first_2q <= 1'b0;
    end else begin
      valid_2q <= valid_1q;
      first_2q <= first_1q;
    end
  end

  always_ff @(posedge clk_i) begin
    sorted_2q <= sorted;
  end

  // stage 3: one-cycle merge into the list
  item_t [DEPTH-1:0] list_q;
  item_t [DEPTH-1:0] list;
  item_t [DEPTH-1:0] merged;
  logic [DEPTH-1:0][New-1:0] new_above;

  // a first group merges into an empty list
  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      list[k] = first_2q ? '0 : list_q[k];
    end
  end

  // both lists are sorted, so the new items above a list item are a prefix of the new list and
  // the list items above a new item are a prefix of the list. an item's slot is its index plus
  // the length of that prefix, read off the thermometer of comparisons
  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      for (int i = 0; i < New; i++) begin
        new_above[k][i] = sorted_2q[i].valid && (!list[k].valid || sorted_2q[i].key > list[k].key);
      end
    end
  end

  always_comb begin
    merged = '0;
    for (int s = 0; s < DEPTH; s++) begin
      for (int k = 0; k <= s; k++) begin
        int   m;
        logic take;
        m = s - k;
        take = 1'b0;
        if (m <= New) begin
          if (m == 0) begin
            take = !new_above[k][0];
          end else if (m == New) begin
            take = new_above[k][New-1];
          end else begin
            take = new_above[k][m-1] && !new_above[k][m];
          end
          if (take) begin
            merged[s] |= list[k];
          end
        end
      end
      for (int i = 0; i < New && i <= s; i++) begin
        int   m;
        logic take;
        m = s - i;
        if (m == 0) begin
          take = new_above[0][i];
        end else begin
          take = !new_above[m-1][i] && new_above[m][i];
        end
        if (take) begin
          merged[s] |= sorted_2q[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
    end else if (valid_2q) begin
      list_q <= merged;
    end
  end

  for (genvar k = 0; k < DEPTH; k++) begin : g_list
    assign list_valid_o[k] = list_q[k].valid;
    assign list_key_o[k]   = list_q[k].key;
    assign list_data_o[k]  = list_q[k].data;
  end

  // assertions
  for (genvar s = 0; s < New; s++) begin : g_rank_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_1q |-> $onehot(
        {
          rank_1q[3] == RankW'(s),
          rank_1q[2] == RankW'(s),
          rank_1q[1] == RankW'(s),
          rank_1q[0] == RankW'(s)
        }
    ));
  end

  for (genvar s = 0; s + 1 < DEPTH; s++) begin : g_list_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     list_q[s+1].valid |-> list_q[s].valid && list_q[s].key > list_q[s+1].key);
    for (genvar t = s + 1; t < DEPTH; t++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       list_q[s].valid && list_q[t].valid |-> list_q[s].key != list_q[t].key);
    end
  end

  for (genvar s = 0; s < DEPTH; s++) begin : g_empty_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !list_q[s].valid |-> list_q[s].key == '0 && list_q[s].data == '0);
  end

  for (genvar s = 0; s + 1 < New; s++) begin : g_sorted_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_2q && sorted_2q[s+1].valid |-> sorted_2q[s].valid &&
                     sorted_2q[s].key > sorted_2q[s+1].key);
  end

  initial begin
    assert (DEPTH >= 1);
    assert (New == 4);
  end

endmodule
