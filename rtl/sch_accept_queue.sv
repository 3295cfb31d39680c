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

    // irregular strobe and the crossing it opens
    input logic strike_i,
    input logic [SCH_XING_W-1:0] strike_xing_i,

    // readers
    input logic [Links-1:0][SCH_QPTR_W-1:0] builder_ptr_i,
    output accept_t [SCH_ACCEPT_DEPTH-1:0] entry_o,
    output logic [SCH_ACCEPT_DEPTH-1:0] expired_o,
    output logic [SCH_ACCEPT_DEPTH-1:0][SCH_DELAY_W:0] split_o,
    output logic [SCH_QPTR_W-1:0] head_o,

    // reserved level
    output logic [LevelW-1:0] level_o,
    output logic [LevelW-1:0] level_next_o,
    output logic full_o
);

  localparam int unsigned IndexW = SCH_QPTR_W - 1;
  localparam logic [SCH_XING_W-1:0] Reach = SCH_XING_W'(SCH_RING_REACH);
  localparam logic [LevelW-1:0] Depth = LevelW'(SCH_ACCEPT_DEPTH);
  localparam int unsigned SplitW = SCH_DELAY_W + 1;
  localparam logic [SplitW-1:0] SplitNone = SplitW'(1 << SCH_DELAY_W);

  function automatic logic window_expired(logic [SCH_XING_W-1:0] xing,
                                          logic [SCH_XING_W-1:0] start);
    logic [SCH_XING_W-1:0] age;
    age = xing - start;
    return !age[SCH_XING_W-1] && (age > Reach);
  endfunction

  function automatic logic [SCH_XING_W-1:0] window_last(logic [SCH_XING_W-1:0] start,
                                                        logic [SCH_WIN_W-1:0] window);
    return start + SCH_XING_W'(window) - SCH_XING_W'(1);
  endfunction

  // smallest arrival delay whose rows from strike - delay on reach the window's last crossing
  function automatic logic [SplitW-1:0] split_delay(logic [SCH_XING_W-1:0] last,
                                                    logic [SCH_XING_W-1:0] strike);
    logic [SCH_XING_W-1:0] gap;
    gap = strike - last;
    if (gap[SCH_XING_W-1]) begin
      return '0;
    end else if (gap >= SCH_XING_W'(SplitNone)) begin
      return SplitNone;
    end
    return gap[SplitW-1:0];
  endfunction

  accept_t [SCH_ACCEPT_DEPTH-1:0] entry;
  logic [SCH_ACCEPT_DEPTH-1:0] expired;
  logic [SCH_ACCEPT_DEPTH-1:0][SCH_XING_W-1:0] entry_last;
  logic [SCH_ACCEPT_DEPTH-1:0][SplitW-1:0] entry_split;
  logic [SCH_ACCEPT_DEPTH-1:0][SplitW-1:0] split;
  logic [SCH_ACCEPT_DEPTH-1:0][SplitW-1:0] split_next;
  logic [SCH_ACCEPT_DEPTH-1:0] refill;
  logic strike_q;
  logic [SCH_XING_W-1:0] strike_xing_q;
  logic [SCH_XING_W-1:0] push_last;
  logic [SplitW-1:0] push_split;
  logic [SCH_QPTR_W-1:0] head;
  logic [SCH_QPTR_W-1:0] tail;
  logic [SCH_QPTR_W-1:0] stored;
  logic [LevelW-1:0] level;
  logic [LevelW-1:0] level_next;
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

  always_comb begin
    level_next = level;
    if (reserve_i && !release_tail) begin
      level_next = level + 1'b1;
    end else if (release_tail && !reserve_i) begin
      level_next = level - 1'b1;
    end
  end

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
      level <= level_next;
    end
  end

  // entries
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry[head[IndexW-1:0]] <= push_entry_i;
    end
  end

  // A new entry is aged as it is written, because a late accept can name a crossing that is
  // already out of reach. An entry queued window-lost has no window start and is expired at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired <= '0;
    end else begin
      for (int i = 0; i < SCH_ACCEPT_DEPTH; i++) begin
        if (push_i && head[IndexW-1:0] == IndexW'(i)) begin
          expired[i] <= push_entry_i.window_lost || window_expired(xing_i, push_entry_i.start);
        end else begin
          expired[i] <= expired[i] || window_expired(xing_i, entry[i].start);
        end
      end
    end
  end

  // delays that an irregular strobe splits

  // A link with arrival delay D writes the rows from R - D on from frames that came after the
  // strobe, so each entry keeps the smallest delay for which its window reaches that far. An accept
  // pushed in the cycle after the strike was taken a cycle before the strobe, so the strike is
  // held for one cycle to reach it as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strike_q <= 1'b0;
      strike_xing_q <= '0;
    end else begin
      strike_q <= strike_i;
      strike_xing_q <= strike_xing_i;
    end
  end

  assign push_last = window_last(push_entry_i.start, push_entry_i.window);

  // an entry queued window-lost has no window for a strike to split
  always_comb begin
    push_split = SplitNone;
    if (strike_i) begin
      push_split = split_delay(push_last, strike_xing_i);
    end
    if (strike_q && split_delay(push_last, strike_xing_q) < push_split) begin
      push_split = split_delay(push_last, strike_xing_q);
    end
    if (push_entry_i.window_lost) begin
      push_split = SplitNone;
    end
  end

  always_comb begin
    for (int i = 0; i < SCH_ACCEPT_DEPTH; i++) begin
      entry_last[i]  = window_last(entry[i].start, entry[i].window);
      entry_split[i] = split_delay(entry_last[i], strike_xing_i);
    end
  end

  always_comb begin
    for (int i = 0; i < SCH_ACCEPT_DEPTH; i++) begin
      refill[i] = push_i && head[IndexW-1:0] == IndexW'(i);
      split_next[i] = split[i];
      if (refill[i]) begin
        split_next[i] = push_split;
      end else if (strike_i && !entry[i].window_lost && entry_split[i] < split[i]) begin
        split_next[i] = entry_split[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split <= {SCH_ACCEPT_DEPTH{SplitNone}};
    end else begin
      split <= split_next;
    end
  end

  assign entry_o = entry;
  assign split_o = split;
  assign expired_o = expired;
  assign head_o = head;
  assign level_o = level;
  assign level_next_o = level_next;
  assign full_o = (level == Depth);

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) level <= Depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stored) <= 32'(level));
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> !full_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_i |-> 32'(stored) < SCH_ACCEPT_DEPTH);

  // an irregular strobe only lowers the split delay of a queued entry, to at most its own
  for (genvar i = 0; i < SCH_ACCEPT_DEPTH; i++) begin : g_split_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) split[i] <= SplitNone);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !refill[i] |-> split_next[i] <= split[i]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     strike_i && !refill[i] && !entry[i].window_lost |->
                     split_next[i] <= entry_split[i]);
  end

  // an entry queued window-lost stays expired and unsplit while it is held
  for (genvar i = 0; i < SCH_ACCEPT_DEPTH; i++) begin : g_lost_check
    logic [IndexW-1:0] place;
    assign place = IndexW'(i) - tail[IndexW-1:0];
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     SCH_QPTR_W'(place) < stored && entry[i].window_lost |->
                     expired[i] && split[i] == SplitNone);
  end

  // builders stay between the tail and the head
  for (genvar l = 0; l < Links; l++) begin : g_builder_check
    logic [SCH_QPTR_W-1:0] lead;
    assign lead = builder_ptr_i[l] - tail;
    assert property (@(posedge clk_i) disable iff (!rst_ni) lead <= stored);
  end

endmodule
