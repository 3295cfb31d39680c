module sch_jtp_merge_formal
  import sch_jtp_formal_pkg::*;
#(
    localparam int unsigned Depth = JTP_FORMAL_MERGE_DEPTH,
    localparam int unsigned KeyW  = JTP_FORMAL_MERGE_KEY_W,
    localparam int unsigned DataW = JTP_FORMAL_MERGE_DATA_W,
    localparam int unsigned New   = 4,
    localparam int unsigned Keys  = 1 << KeyW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic first_i,
    input logic [New-1:0] item_valid_i,
    input logic [New-1:0][KeyW-1:0] key_i,
    input logic [New-1:0][DataW-1:0] data_i
);

  localparam int unsigned CountW = $clog2(Keys + 1);

  logic [New-1:0] item_valid;
  logic [Depth-1:0] list_valid;
  logic [Depth-1:0][KeyW-1:0] list_key;
  logic [Depth-1:0][DataW-1:0] list_data;
  logic merge_first;

  // The proof must start in reset, and only an initial value can say so.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    reset_seen <= reset_seen || !rst_ni;
  end

  assume property (@(posedge clk_i) reset_seen || !rst_ni);

  // keys offered since the last first group, groups in flight included
  logic [Keys-1:0] offered_q;
  logic [Keys-1:0] offered_base;
  logic [Keys-1:0] offered;
  logic [Keys-1:0][DataW-1:0] data_q;
  logic [Keys-1:0][DataW-1:0] data_next;

  // The sorter's keys hold the tower position, so they never repeat within a crossing. An item
  // whose key was already offered since the last first group is therefore dropped here.
  always_comb begin
    offered_base = first_i ? '0 : offered_q;
    offered = offered_base;
    data_next = data_q;
    for (int i = 0; i < New; i++) begin
      item_valid[i] = item_valid_i[i] && !offered[key_i[i]];
      if (item_valid[i]) begin
        offered[key_i[i]]   = 1'b1;
        data_next[key_i[i]] = data_i[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= '0;
      data_q <= '0;
    end else if (valid_i) begin
      offered_q <= offered;
      data_q <= data_next;
    end
  end

  sch_jtp_merge_dut_formal u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_i),
      .first_i      (first_i),
      .item_valid_i (item_valid),
      .key_i        (key_i),
      .data_i       (data_i),
      .list_valid_o (list_valid),
      .list_key_o   (list_key),
      .list_data_o  (list_data),
      .merge_first_o(merge_first)
  );

  // shadow of the offered items, two cycles behind to line up with the list
  logic [1:0][Keys-1:0] seen_q;
  logic [1:0][Keys-1:0][DataW-1:0] seen_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      seen_data_q <= '0;
    end else begin
      seen_q <= {seen_q[0], offered_q};
      seen_data_q <= {seen_data_q[0], data_q};
    end
  end

  // expected list: the largest seen keys in falling order
  logic [Depth-1:0] expected_valid;
  logic [Depth-1:0][KeyW-1:0] expected_key;
  logic [Depth-1:0][DataW-1:0] expected_data;
  logic [CountW-1:0] seen_count;

  always_comb begin
    expected_valid = '0;
    expected_key = '0;
    expected_data = '0;
    seen_count = '0;
    for (int k = Keys - 1; k >= 0; k--) begin
      if (seen_q[1][k]) begin
        for (int s = 0; s < Depth; s++) begin
          if (32'(seen_count) == s) begin
            expected_valid[s] = 1'b1;
            expected_key[s]   = KeyW'(k);
            expected_data[s]  = seen_data_q[1][k];
          end
        end
        seen_count = seen_count + 1'b1;
      end
    end
  end

  // the list is the top of the seen items, nothing lost, duplicated or out of order
  for (genvar s = 0; s < Depth; s++) begin : g_slot
    assert property (@(posedge clk_i) disable iff (!rst_ni) list_valid[s] == expected_valid[s]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !expected_valid[s] || list_key[s] == expected_key[s]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !expected_valid[s] || list_data[s] == expected_data[s]);
  end

  // reachability: a full list after more items than it holds, then a first group
  logic overflowed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflowed_q <= 1'b0;
    end else if (&list_valid && 32'(seen_count) > Depth + 1) begin
      overflowed_q <= 1'b1;
    end
  end

  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  overflowed_q && &list_valid && 32'(seen_count) == Depth &&
                  merge_first);

endmodule
