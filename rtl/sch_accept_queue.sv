module sch_accept_queue
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    parameter type accept_t = sch_accept_t,
    localparam int unsigned Links = CFG.links,
    localparam int unsigned LevelW = $clog2(SCH_ACCEPT_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // accepts on their way in
    input logic reserve_i,
    input logic push_i,
    input accept_t push_entry_i,
    input logic [SCH_XING_W-1:0] xing_i,

    // readers
    input logic [Links-1:0][SCH_QPTR_W-1:0] builder_ptr_i,
    output accept_t [SCH_ACCEPT_DEPTH-1:0] entry_o,
    output logic [SCH_ACCEPT_DEPTH-1:0] expired_o,
    output logic [SCH_QPTR_W-1:0] head_o,

    // reserved level
    output logic [LevelW-1:0] level_o,
    output logic full_o
);

  localparam int unsigned IndexW = SCH_QPTR_W - 1;
  localparam logic [SCH_XING_W-1:0] Reach = SCH_XING_W'(SCH_RING_REACH);
  localparam logic [LevelW-1:0] Depth = LevelW'(SCH_ACCEPT_DEPTH);

  function automatic logic window_expired(logic [SCH_XING_W-1:0] xing,
                                          logic [SCH_XING_W-1:0] start);
    logic [SCH_XING_W-1:0] age;
    age = xing - start;
    return !age[SCH_XING_W-1] && (age > Reach);
  endfunction

  accept_t [SCH_ACCEPT_DEPTH-1:0] entry;
  logic [SCH_ACCEPT_DEPTH-1:0] expired;
  logic [SCH_QPTR_W-1:0] head;
  logic [SCH_QPTR_W-1:0] tail;
  logic [SCH_QPTR_W-1:0] stored;
  logic [LevelW-1:0] level;
  logic [Links-1:0] passed;
  logic release_tail;

  // tail release
  always_comb begin
    for (int l = 0; l < Links; l++) begin
      passed[l] = builder_ptr_i[l] != tail;
    end
  end

  assign stored = head - tail;
  assign release_tail = (stored != '0) && (&passed);

  // pointers and level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head  <= '0;
      tail  <= '0;
      level <= '0;
    end else begin
      if (push_i) begin
        head <= head + 1'b1;
      end
      if (release_tail) begin
        tail <= tail + 1'b1;
      end
      if (reserve_i && !release_tail) begin
        level <= level + 1'b1;
      end else if (release_tail && !reserve_i) begin
        level <= level - 1'b1;
      end
    end
  end

  // entries
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry[head[IndexW-1:0]] <= push_entry_i;
    end
  end

  // A new entry is aged as it is written, because a late accept can name a crossing that is
  // already out of reach.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired <= '0;
    end else begin
      for (int i = 0; i < SCH_ACCEPT_DEPTH; i++) begin
        if (push_i && head[IndexW-1:0] == IndexW'(i)) begin
          expired[i] <= window_expired(xing_i, push_entry_i.start);
        end else begin
          expired[i] <= expired[i] || window_expired(xing_i, entry[i].start);
        end
      end
    end
  end

  assign entry_o = entry;
  assign expired_o = expired;
  assign head_o = head;
  assign level_o = level;
  assign full_o = (level == Depth);

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) level <= Depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stored) <= 32'(level));
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> !full_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_i |-> 32'(stored) < SCH_ACCEPT_DEPTH);

  // builders stay between the tail and the head
  for (genvar l = 0; l < Links; l++) begin : g_builder_check
    logic [SCH_QPTR_W-1:0] lead;
    assign lead = builder_ptr_i[l] - tail;
    assert property (@(posedge clk_i) disable iff (!rst_ni) lead <= stored);
  end

endmodule
